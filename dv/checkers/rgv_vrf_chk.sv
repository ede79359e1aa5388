// Bound checker for the register file: grants, read ports, write slots, replay, traps and the clear.
module rgv_vrf_chk #(
    parameter int NUNIT = 5,
    parameter int NRD = 3,
    parameter int NWR = 2,
    parameter int NEG = 128,
    parameter int EGA_W = 7,
    parameter int ROB_W = 3,
    parameter int LOG_DEPTH = 32,
    parameter int LOG_W = 6
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [          NUNIT-1:0] req_valid_i,
    input logic [      NUNIT*NRD-1:0] req_rd_en_i,
    input logic [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i,
    input logic [          NUNIT-1:0] req_wr_en_i,
    input logic [    NUNIT*EGA_W-1:0] req_wr_addr_i,
    input logic [    NUNIT*ROB_W-1:0] req_rob_i,
    input logic [          NUNIT-1:0] gnt_o,
    input logic [          ROB_W-1:0] rob_head_i,
    input logic [            NWR-1:0] wp_valid_o,
    input logic [      NWR*EGA_W-1:0] wp_addr_o,
    input logic                       clear_busy_o,
    input logic [          NUNIT-1:0] rp_kill_o,
    input logic                       rp_squash_o,
    input logic [          NUNIT-1:0] rp_wbkill_o,
    input logic                       err_valid_o,
    input logic                       vrf_idle_o,
    input logic                       trap_hold_i,
    input logic                       flush_i,
    input logic [            NWR-1:0] wr_valid_o,
    input logic [          LOG_W-1:0] ul_used_i,
    input logic [            NWR-1:0] ul_restore_i,
    input logic [        NWR*NEG-1:0] lane_sel_wb,
    input logic [          NUNIT-1:0] req_first_i,
    input logic [          NUNIT-1:0] ds_valid_i,
    input logic [    NUNIT*NUNIT-1:0] order_q,
    input logic [          NUNIT-1:0] unit_ok,
    input logic [          NUNIT-1:0] log_write,
    input logic                       log_credit  // an undo-log credit is left
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared constants are included whole, so most of them are unused here.
  `include "rgv_defines.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int DEPTH = RGV_LAT_MAX;
  localparam int GRANT_WAIT_LIMIT = 12;  // Grant order, microarchitecture

  function automatic int unit_latency(int unit);
    case (unit)
      RGV_UNIT_MUL: return RGV_LAT_MUL;
      RGV_UNIT_RDP: return RGV_LAT_RDP;
      RGV_UNIT_LSU: return RGV_LAT_LSU;
      default: return RGV_LAT_ALU;
    endcase
  endfunction

  // WRITES FALLING DUE, COUNTED FROM THE GRANTS
  // Kept per unit, so a kill (granted two cycles ago) and a squash (granted
  // last cycle) take the unit's writes out at the entry its latency gives. A
  // unit whose write-back was suppressed loses all its later writes.
  logic [NUNIT-1:0] wbkill_q;
  int due_q[DEPTH][NUNIT];
  int due_d[DEPTH][NUNIT];
  logic [ROB_W-1:0] rob_q[DEPTH][NUNIT];
  logic [ROB_W-1:0] rob_d[DEPTH][NUNIT];
  logic [EGA_W-1:0] addr_q[DEPTH][NUNIT];
  logic [EGA_W-1:0] addr_d[DEPTH][NUNIT];
  int due_now;
  int due_next[DEPTH];
  int wp_count;

  always_comb begin
    due_now = 0;
    for (int unit = 0; unit < NUNIT; unit++) due_now += due_q[0][unit];
    for (int ahead = 0; ahead < DEPTH; ahead++) begin
      for (int unit = 0; unit < NUNIT; unit++) begin
        int count;
        count = (ahead + 1 < DEPTH) ? due_q[ahead+1][unit] : 0;
        if (flush_i) count = 0;
        if (rp_kill_o[unit] && ahead + 1 == unit_latency(unit) - 2) count = 0;
        if (rp_squash_o && ahead + 1 == unit_latency(unit) - 1) count = 0;
        if (wbkill_q[unit]) count = 0;
        due_d[ahead][unit] = count;
        rob_d[ahead][unit] = (ahead + 1 < DEPTH) ? rob_q[ahead+1][unit] : '0;
        addr_d[ahead][unit] = (ahead + 1 < DEPTH) ? addr_q[ahead+1][unit] : '0;
      end
    end
    for (int unit = 0; unit < NUNIT; unit++) begin
      if (gnt_o[unit] && req_wr_en_i[unit]) begin
        due_d[unit_latency(unit)-1][unit]++;
        rob_d[unit_latency(unit)-1][unit] = req_rob_i[unit*ROB_W+:ROB_W];
        addr_d[unit_latency(unit)-1][unit] = req_wr_addr_i[unit*EGA_W+:EGA_W];
      end
    end
    for (int ahead = 0; ahead < DEPTH; ahead++) begin
      due_next[ahead] = 0;
      for (int unit = 0; unit < NUNIT; unit++) due_next[ahead] += due_d[ahead][unit];
    end
    wp_count = $countones(wp_valid_o);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ahead = 0; ahead < DEPTH; ahead++) begin
        for (int unit = 0; unit < NUNIT; unit++) due_q[ahead][unit] <= 0;
      end
      for (int ahead = 0; ahead < DEPTH; ahead++) begin
        for (int unit = 0; unit < NUNIT; unit++) rob_q[ahead][unit] <= '0;
      end
      for (int ahead = 0; ahead < DEPTH; ahead++) begin
        for (int unit = 0; unit < NUNIT; unit++) addr_q[ahead][unit] <= '0;
      end
      wbkill_q <= '0;
    end else begin
      due_q <= due_d;
      rob_q <= rob_d;
      addr_q <= addr_d;
      wbkill_q <= flush_i ? '0 : rp_wbkill_o;
    end
  end

  // ARRAY READS GRANTED THIS CYCLE
  // A read of an EG that a port writes in this cycle comes from the chain
  // register, and one of an EG written in the next cycle from that write's
  // merged word. Neither takes a read port.
  int array_reads;

  always_comb begin
    array_reads = 0;
    for (int unit = 0; unit < NUNIT; unit++) begin
      for (int slot = 0; slot < NRD; slot++) begin
        logic chained;
        logic [EGA_W-1:0] address;
        address = req_rd_addr_i[(unit*NRD+slot)*EGA_W+:EGA_W];
        chained = 1'b0;
        for (int port = 0; port < NWR; port++) begin
          if (wp_valid_o[port] && wp_addr_o[port*EGA_W+:EGA_W] == address) chained = 1'b1;
        end
        for (int other = 0; other < NUNIT; other++) begin
          if (due_d[0][other] != 0 && addr_d[0][other] == address) chained = 1'b1;
        end
        if (gnt_o[unit] && req_rd_en_i[unit*NRD+slot] && !chained) array_reads++;
      end
    end
  end

  // UNDO-LOG ENTRIES CLAIMED
  // Every write of an instruction other than the oldest lands in the undo
  // log. Reserved ones are counted from the next state against this cycle's
  // head, and a grant may only take an entry that neither the log nor a
  // reservation holds.
  int log_grants;
  int log_resv_d;
  int log_resv_q;

  always_comb begin
    log_grants = 0;
    for (int unit = 0; unit < NUNIT; unit++) begin
      if (gnt_o[unit] && req_wr_en_i[unit] && req_rob_i[unit*ROB_W+:ROB_W] != rob_head_i)
        log_grants++;
    end
    log_resv_d = 0;
    for (int ahead = 0; ahead < DEPTH; ahead++) begin
      for (int unit = 0; unit < NUNIT; unit++) begin
        if (due_d[ahead][unit] != 0 && rob_d[ahead][unit] != rob_head_i) log_resv_d++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) log_resv_q <= 0;
    else log_resv_q <= log_resv_d;
  end

  // CLEAR LENGTH
  int cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_q <= 0;
    else if (cycles_q < RGV_CLEAR_CYCLES + 1) cycles_q <= cycles_q + 1;
  end

  // REFUSED READY CYCLES
  // A ranked request is ready when its reads are ready while grants are
  // allowed, as the arbiter's own lookups find them, and its write, when it
  // needs an undo-log credit, finds one left. The count restarts at each
  // grant and whenever the ranked request is withdrawn.
  logic [NUNIT-1:0] unit_ready;
  int wait_q[NUNIT];

  always_comb begin
    for (int unit = 0; unit < NUNIT; unit++) begin
      unit_ready[unit] = unit_ok[unit] && (!log_write[unit] || log_credit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unit = 0; unit < NUNIT; unit++) wait_q[unit] <= 0;
    end else begin
      for (int unit = 0; unit < NUNIT; unit++) begin
        if (gnt_o[unit] || !req_valid_i[unit] || req_first_i[unit]) wait_q[unit] <= 0;
        else if (unit_ready[unit] && wait_q[unit] <= GRANT_WAIT_LIMIT) wait_q[unit] <= wait_q[unit] + 1;
      end
    end
  end

  // PROPERTIES
  // The asynchronous reset also disables the properties, which Verilator
  // reports as a reset used both ways.
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_valid_i) == '0)
  else $error("grant without a request: gnt %b req %b", gnt_o, req_valid_i);

  a_read_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_reads <= NRD)
  else $error("%0d array reads granted", array_reads);

  a_no_gnt_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_busy_o |-> gnt_o == '0)
  else $error("grant during the clear");

  a_no_gnt_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_hold_i || flush_i |-> gnt_o == '0)
  else $error("grant during trap_hold_i or flush_i");

  a_no_gnt_in_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_squash_o |-> gnt_o == '0)
  else $error("grant in the cycle of a squash");

  a_log_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_grants != 0 |-> int'(ul_used_i) + log_resv_q + log_grants <= LOG_DEPTH)
  else
    $error(
        "%0d log writes granted with %0d entries in use and %0d reserved",
        log_grants,
        ul_used_i,
        log_resv_q
    );

  // at most one write per port and cycle, so no two reservations share one
  for (genvar ahead = 0; ahead < DEPTH; ahead++) begin : g_slots
    a_write_slots :
    assert property (@(posedge clk_i) disable iff (!rst_ni) due_next[ahead] <= NWR)
    else $error("%0d writes reserved for one cycle", due_next[ahead]);
  end

  // a port writes exactly when a granted write that was not cancelled falls due
  a_wp_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wp_count == due_now)
  else $error("%0d port writes, %0d due", wp_count, due_now);

  a_wp_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&wp_valid_o) |-> wp_addr_o[0+:EGA_W] != wp_addr_o[EGA_W+:EGA_W])
  else $error("both ports write one EG");

  a_lane_sel_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_sel_wb[0+:NEG] & lane_sel_wb[NEG+:NEG]) == '0)
  else $error("both ports select one EG for a write");

  for (genvar port = 0; port < NWR; port++) begin : g_port
    a_lane_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_sel_wb[port*NEG+:NEG]))
    else $error("write port %0d selects several EGs", port);
  end

  a_wr_is_wp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o == wp_valid_o)
  else $error("undo-log report %b differs from the port writes %b", wr_valid_o, wp_valid_o);

  a_no_wp_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_busy_o |-> wp_valid_o == '0)
  else $error("port write reported during the clear");

  a_clear_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_busy_o == (cycles_q < RGV_CLEAR_CYCLES))
  else $error("clear_busy_o %b in cycle %0d after reset", clear_busy_o, cycles_q);

  a_clear_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_busy_o |=> !clear_busy_o)
  else $error("clear restarted without reset");

  // REPLAY AND TRAP REPORTS
  a_kill_squashes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_kill_o != '0 |-> rp_squash_o)
  else $error("kill %b without a squash", rp_kill_o);

  a_err_kills_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |-> &rp_kill_o)
  else $error("uncorrectable word reported with kill %b", rp_kill_o);

  a_wbkill_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_wbkill_o != '0 |-> wp_valid_o != '0)
  else $error("write-back suppressed with no write due");

  // the first suppressed write-back is the uncorrectable word, the rest follow it
  a_wbkill_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_wbkill_o != '0 && wbkill_q == '0 |=> err_valid_o)
  else $error("suppressed write-back without an uncorrectable-word report");


  a_flush_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> wp_valid_o == '0)
  else $error("a write fell due after a flush");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_idle_o |-> wp_valid_o == '0)
  else $error("vrf_idle_o with a write due");

  // the undo log writes back only while grants are held and nothing is reserved
  a_restore_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ul_restore_i != '0 |-> trap_hold_i && vrf_idle_o)
  else $error("undo-log restore while writes or micro-ops are in flight");

  // FIRST MICRO-OPS AND GRANT ORDER
  logic order_total;

  always_comb begin
    order_total = 1'b1;
    for (int v = 0; v < NUNIT; v++) begin
      for (int u = 0; u < NUNIT; u++) begin
        if (v != u && order_q[v*NUNIT+u] == order_q[u*NUNIT+v]) order_total = 1'b0;
        for (int w = 0; w < NUNIT; w++) begin
          if (v != w && order_q[v*NUNIT+u] && order_q[u*NUNIT+w] && !order_q[v*NUNIT+w])
            order_total = 1'b0;
        end
      end
    end
  end

  a_first_with_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & req_first_i & ~ds_valid_i) == '0)
  else $error("first micro-op granted without its dispatch");

  a_first_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o & req_first_i))
  else $error("two first micro-ops granted in one cycle");

  for (genvar unit = 0; unit < NUNIT; unit++) begin : g_wait
    a_grant_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unit_ready[unit] && !gnt_o[unit] |-> wait_q[unit] < GRANT_WAIT_LIMIT)
    else $error("unit %0d refused in %0d ready cycles", unit, $sampled(wait_q[unit]) + 1);
  end

  a_order_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_total)
  else $error("grant order is not a total order");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rgv_vrf rgv_vrf_chk #(
    .NUNIT(NUNIT),
    .NRD(NRD),
    .NWR(NWR),
    .NEG(NEG),
    .EGA_W(EGA_W),
    .ROB_W(ROB_W),
    .LOG_DEPTH(LOG_DEPTH),
    .LOG_W(LOG_W)
) u_vrf_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_rd_en_i  (req_rd_en_i),
    .req_rd_addr_i(req_rd_addr_i),
    .req_wr_en_i  (req_wr_en_i),
    .req_wr_addr_i(req_wr_addr_i),
    .req_rob_i    (req_rob_i),
    .gnt_o        (gnt_o),
    .rob_head_i   (rob_head_i),
    .wp_valid_o   (wp_valid_o),
    .wp_addr_o    (wp_addr_o),
    .clear_busy_o (clear_busy_o),
    .rp_kill_o    (rp_kill_o),
    .rp_squash_o  (rp_squash_o),
    .rp_wbkill_o  (rp_wbkill_o),
    .err_valid_o  (err_valid_o),
    .vrf_idle_o   (vrf_idle_o),
    .trap_hold_i  (trap_hold_i),
    .flush_i      (flush_i),
    .wr_valid_o   (wr_valid_o),
    .ul_used_i    (ul_used_i),
    .ul_restore_i (ul_restore_i),
    .lane_sel_wb  (lane_sel_wb),
    .req_first_i  (req_first_i),
    .ds_valid_i   (ds_valid_i),
    .order_q      (u_arb.order_q),
    .unit_ok      (u_arb.unit_ok),
    .log_write    (u_arb.log_write),
    .log_credit   (u_arb.log_credits[1])
);
