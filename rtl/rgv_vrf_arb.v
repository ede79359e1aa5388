// Register-file port arbiter: grants whole micro-ops and keeps the write-port reservations.
module rgv_vrf_arb #(
    parameter integer NUNIT  = 5,
    parameter integer NRD    = 3,
    parameter integer NWR    = 2,
    parameter integer NEG    = 128,
    parameter integer EGA_W  = 7,
    parameter integer ROB_W  = 3,
    parameter integer UNIT_W = 3,
    parameter integer DEPTH  = 5
) (
    input wire clk_i,
    input wire rst_ni,

    // requests
    input  wire [          NUNIT-1:0] req_valid_i,
    input  wire [      NUNIT*NRD-1:0] req_rd_en_i,
    input  wire [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i,
    input  wire [      NUNIT*NRD-1:0] req_rd_chk_i,
    input  wire [          NUNIT-1:0] req_wr_en_i,
    input  wire [    NUNIT*EGA_W-1:0] req_wr_addr_i,
    input  wire [    NUNIT*ROB_W-1:0] req_rob_i,
    input  wire [    NUNIT*NUNIT-1:0] req_prod_i,
    output reg  [          NUNIT-1:0] gnt_o,
    input  wire                       gnt_hold_i,
    input  wire                       clear_busy_i,
    input  wire [          ROB_W-1:0] rob_head_i,
    input  wire [            NEG-1:0] sb_ready_i,

    // read stage selects
    output wire [                NRD-1:0] rd_valid_o,
    output wire [            NRD*NEG-1:0] rd_sel_o,
    output wire [          NRD*EGA_W-1:0] rd_addr_o,
    output wire [                NRD-1:0] rd_chk_o,
    output wire [NUNIT*NRD*(NRD+NWR)-1:0] opd_src_o,   // one-hot: array ports, then chain registers

    // reservations falling due in this cycle and in the next
    output wire [       NWR-1:0] due_valid_o,
    output wire [NWR*UNIT_W-1:0] due_unit_o,
    output wire [ NWR*EGA_W-1:0] due_addr_o,
    output wire [ NWR*ROB_W-1:0] due_rob_o,
    output wire [       NWR-1:0] next_valid_o,
    output wire [ NWR*EGA_W-1:0] next_addr_o
);

  `include "rgv_defines.vh"

  localparam integer NSRC = NRD + NWR;
  localparam integer NSLOT = NUNIT * NRD;
  localparam integer CNT_W = $clog2(NRD + 1);
  localparam integer RANK_W = $clog2(NUNIT);
  localparam integer WPORT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam integer KEY_W = 2 + ROB_W;
  localparam integer NLAT = DEPTH + 1;

  function automatic integer unit_latency;
    input integer unit;
    begin
      if (unit == RGV_UNIT_MUL) unit_latency = RGV_LAT_MUL;
      else if (unit == RGV_UNIT_RDP) unit_latency = RGV_LAT_RDP;
      else if (unit == RGV_UNIT_LSU) unit_latency = RGV_LAT_LSU;
      else unit_latency = RGV_LAT_ALU;
    end
  endfunction

  // RESERVATION STATE
  reg [NWR*DEPTH-1:0] res_valid_q;
  reg [NWR*DEPTH*UNIT_W-1:0] res_unit_q;
  reg [NWR*DEPTH*EGA_W-1:0] res_addr_q;
  reg [NWR*DEPTH*ROB_W-1:0] res_rob_q;

  // READ READINESS
  // A read is served by a chain register when a port writes its EG in this
  // cycle, and stalls while a write to it is reserved for a later cycle.
  reg [NSLOT-1:0] slot_chain;
  reg [NSLOT*NWR-1:0] slot_chain_port;
  reg [NUNIT-1:0] unit_ready;
  reg [NUNIT-1:0] unit_chain;
  reg [NUNIT*CNT_W-1:0] unit_reads;
  reg [EGA_W-1:0] slot_addr;
  reg slot_pending;
  reg slot_ok;
  integer ready_unit;
  integer ready_slot;
  integer ready_port;
  integer ready_entry;

  always @* begin
    slot_chain = {NSLOT{1'b0}};
    slot_chain_port = {NSLOT * NWR{1'b0}};
    unit_ready = {NUNIT{1'b0}};
    unit_chain = {NUNIT{1'b0}};
    unit_reads = {NUNIT * CNT_W{1'b0}};
    for (ready_unit = 0; ready_unit < NUNIT; ready_unit = ready_unit + 1) begin
      unit_ready[ready_unit] = req_valid_i[ready_unit];
      for (ready_slot = 0; ready_slot < NRD; ready_slot = ready_slot + 1) begin
        slot_addr = req_rd_addr_i[(ready_unit*NRD+ready_slot)*EGA_W+:EGA_W];
        slot_pending = 1'b0;
        for (ready_port = 0; ready_port < NWR; ready_port = ready_port + 1) begin
          if (res_valid_q[ready_port*DEPTH]
              && res_addr_q[ready_port*DEPTH*EGA_W+:EGA_W] == slot_addr
              && !slot_chain[ready_unit*NRD+ready_slot]) begin
            slot_chain[ready_unit*NRD+ready_slot] = 1'b1;
            slot_chain_port[(ready_unit*NRD+ready_slot)*NWR+ready_port] = 1'b1;
          end
          for (ready_entry = 1; ready_entry < DEPTH; ready_entry = ready_entry + 1) begin
            if (res_valid_q[ready_port*DEPTH+ready_entry]
                && res_addr_q[(ready_port*DEPTH+ready_entry)*EGA_W+:EGA_W] == slot_addr) begin
              slot_pending = 1'b1;
            end
          end
        end
        // A checked read needs its writer's own write: the chain register of a
        // port that writes this EG for an older writer of the same unit does
        // not count, and sb_ready_i already holds this cycle's tagged writes.
        slot_ok = !slot_pending
            && (!req_rd_chk_i[ready_unit*NRD+ready_slot] || sb_ready_i[slot_addr]);
        if (req_rd_en_i[ready_unit*NRD+ready_slot]) begin
          if (!slot_ok) unit_ready[ready_unit] = 1'b0;
          if (slot_chain[ready_unit*NRD+ready_slot]) unit_chain[ready_unit] = 1'b1;
          else unit_reads[ready_unit*CNT_W+:CNT_W] = unit_reads[ready_unit*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end
  end

  // FREE WRITE PORTS AT EACH UNIT'S WRITE CYCLE
  wire [NUNIT*NWR-1:0] unit_free;

  genvar free_unit;
  genvar free_port;
  generate
    for (free_unit = 0; free_unit < NUNIT; free_unit = free_unit + 1) begin : g_free
      localparam integer LATENCY = unit_latency(free_unit);
      for (free_port = 0; free_port < NWR; free_port = free_port + 1) begin : g_port
        if (LATENCY >= DEPTH) begin : g_beyond
          assign unit_free[free_unit*NWR+free_port] = 1'b1;
        end else begin : g_within
          assign unit_free[free_unit*NWR+free_port] = ~res_valid_q[free_port*DEPTH+LATENCY];
        end
      end
    end
  endgenerate

  // PRIORITY
  // Key, lowest first: chain readers, then units whose gr_prod names another
  // requesting unit, then ROB age. Among the second group the youngest goes
  // first, because a consumer is younger than its producer and this keeps
  // every consumer ahead of every producer it names.
  reg [NUNIT*KEY_W-1:0] unit_key;
  reg [NUNIT*NUNIT-1:0] ahead;  // bit v*NUNIT+u: unit v ranks before unit u
  reg [NUNIT*RANK_W-1:0] unit_rank;
  reg [ROB_W-1:0] age;
  reg catch_up;
  reg [KEY_W-1:0] key_u;
  reg [KEY_W-1:0] key_v;
  integer key_unit;
  integer rank_unit;
  integer rank_other;

  always @* begin
    unit_key = {NUNIT * KEY_W{1'b0}};
    for (key_unit = 0; key_unit < NUNIT; key_unit = key_unit + 1) begin
      age = req_rob_i[key_unit*ROB_W+:ROB_W] - rob_head_i;
      catch_up = 1'b0;
      for (rank_other = 0; rank_other < NUNIT; rank_other = rank_other + 1) begin
        if (rank_other != key_unit && req_prod_i[key_unit*NUNIT+rank_other] && req_valid_i[rank_other])
          catch_up = 1'b1;
      end
      unit_key[key_unit*KEY_W+:KEY_W] = {~unit_chain[key_unit], ~catch_up, catch_up ? ~age : age};
    end

    ahead = {NUNIT * NUNIT{1'b0}};
    unit_rank = {NUNIT * RANK_W{1'b0}};
    for (rank_unit = 0; rank_unit < NUNIT; rank_unit = rank_unit + 1) begin
      key_u = unit_key[rank_unit*KEY_W+:KEY_W];
      for (rank_other = 0; rank_other < NUNIT; rank_other = rank_other + 1) begin
        key_v = unit_key[rank_other*KEY_W+:KEY_W];
        if (rank_other < rank_unit) ahead[rank_other*NUNIT+rank_unit] = key_v <= key_u;
        else if (rank_other > rank_unit) ahead[rank_other*NUNIT+rank_unit] = key_v < key_u;
        if (ahead[rank_other*NUNIT+rank_unit])
          unit_rank[rank_unit*RANK_W+:RANK_W] = unit_rank[rank_unit*RANK_W+:RANK_W] + 1'b1;
      end
    end
  end

  // GRANTS IN PRIORITY ORDER
  // Ranks form a permutation, so each position picks exactly one unit. A unit
  // that does not fit takes nothing and lower ranks may still be granted.
  wire grant_allowed = !gnt_hold_i && !clear_busy_i;
  reg [CNT_W:0] reads_used;
  reg [NLAT*NWR-1:0] port_taken;  // write port claimed this cycle, by latency
  reg [NUNIT*CNT_W-1:0] unit_base;  // first array read port of a granted unit
  reg [NUNIT*WPORT_W-1:0] unit_wport;
  reg [NWR-1:0] avail;
  reg port_found;
  integer grant_rank;
  integer grant_unit;
  integer grant_port;

  always @* begin
    gnt_o = {NUNIT{1'b0}};
    reads_used = {(CNT_W + 1) {1'b0}};
    port_taken = {NLAT * NWR{1'b0}};
    unit_base = {NUNIT * CNT_W{1'b0}};
    unit_wport = {NUNIT * WPORT_W{1'b0}};
    avail = {NWR{1'b0}};
    port_found = 1'b0;
    for (grant_rank = 0; grant_rank < NUNIT; grant_rank = grant_rank + 1) begin
      for (grant_unit = 0; grant_unit < NUNIT; grant_unit = grant_unit + 1) begin
        if (unit_rank[grant_unit*RANK_W+:RANK_W] == grant_rank[RANK_W-1:0]) begin
          avail = unit_free[grant_unit*NWR+:NWR] & ~port_taken[unit_latency(grant_unit)*NWR+:NWR];
          if (grant_allowed && unit_ready[grant_unit]
              && reads_used + {1'b0, unit_reads[grant_unit*CNT_W+:CNT_W]} <= NRD[CNT_W:0]
              && (!req_wr_en_i[grant_unit] || (|avail))) begin
            gnt_o[grant_unit] = 1'b1;
            unit_base[grant_unit*CNT_W+:CNT_W] = reads_used[CNT_W-1:0];
            reads_used = reads_used + {1'b0, unit_reads[grant_unit*CNT_W+:CNT_W]};
            if (req_wr_en_i[grant_unit]) begin
              port_found = 1'b0;
              for (grant_port = 0; grant_port < NWR; grant_port = grant_port + 1) begin
                if (avail[grant_port] && !port_found) begin
                  port_found = 1'b1;
                  unit_wport[grant_unit*WPORT_W+:WPORT_W] = grant_port[WPORT_W-1:0];
                  port_taken[unit_latency(grant_unit)*NWR+grant_port] = 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  // READ PORT AND OPERAND SOURCE ASSIGNMENT
  reg [NRD-1:0] rd_valid_d;
  reg [NRD*EGA_W-1:0] rd_addr_d;
  reg [NRD-1:0] rd_chk_d;
  reg [NSLOT*NSRC-1:0] opd_src_d;
  reg [CNT_W-1:0] next_port;
  reg [NSRC-1:0] array_src;
  integer assign_unit;
  integer assign_slot;
  integer assign_wport;

  always @* begin
    rd_valid_d = {NRD{1'b0}};
    rd_addr_d  = {NRD * EGA_W{1'b0}};
    rd_chk_d   = {NRD{1'b0}};
    opd_src_d  = {NSLOT * NSRC{1'b0}};
    next_port  = {CNT_W{1'b0}};
    array_src  = {NSRC{1'b0}};
    for (assign_unit = 0; assign_unit < NUNIT; assign_unit = assign_unit + 1) begin
      next_port = unit_base[assign_unit*CNT_W+:CNT_W];
      for (assign_slot = 0; assign_slot < NRD; assign_slot = assign_slot + 1) begin
        if (gnt_o[assign_unit] && req_rd_en_i[assign_unit*NRD+assign_slot]) begin
          if (slot_chain[assign_unit*NRD+assign_slot]) begin
            for (assign_wport = 0; assign_wport < NWR; assign_wport = assign_wport + 1) begin
              opd_src_d[(assign_unit*NRD+assign_slot)*NSRC+NRD+assign_wport] =
                  slot_chain_port[(assign_unit*NRD+assign_slot)*NWR+assign_wport];
            end
          end else begin
            rd_valid_d[next_port] = 1'b1;
            rd_addr_d[next_port*EGA_W+:EGA_W] =
                req_rd_addr_i[(assign_unit*NRD+assign_slot)*EGA_W+:EGA_W];
            rd_chk_d[next_port] = req_rd_chk_i[assign_unit*NRD+assign_slot];
            array_src = {{(NSRC - 1) {1'b0}}, 1'b1} << next_port;
            opd_src_d[(assign_unit*NRD+assign_slot)*NSRC+:NSRC] = array_src;
            next_port = next_port + 1'b1;
          end
        end
      end
    end
  end

  // ONE-HOT READ SELECTS
  wire [NRD*NEG-1:0] rd_sel_d;

  genvar sel_port;
  genvar sel_address;
  generate
    for (sel_port = 0; sel_port < NRD; sel_port = sel_port + 1) begin : g_sel_port
      for (sel_address = 0; sel_address < NEG; sel_address = sel_address + 1) begin : g_sel
        localparam [EGA_W-1:0] ADDRESS = sel_address;
        assign rd_sel_d[sel_port*NEG+sel_address] =
            rd_valid_d[sel_port] && rd_addr_d[sel_port*EGA_W+:EGA_W] == ADDRESS;
      end
    end
  endgenerate

  // RESERVATION UPDATE
  reg [NWR*DEPTH-1:0] res_valid_d;
  reg [NWR*DEPTH*UNIT_W-1:0] res_unit_d;
  reg [NWR*DEPTH*EGA_W-1:0] res_addr_d;
  reg [NWR*DEPTH*ROB_W-1:0] res_rob_d;
  reg [WPORT_W-1:0] new_port;
  integer shift_port;
  integer shift_entry;
  integer new_unit;
  integer new_entry;

  always @* begin
    res_valid_d = {NWR * DEPTH{1'b0}};
    res_unit_d  = {NWR * DEPTH * UNIT_W{1'b0}};
    res_addr_d  = {NWR * DEPTH * EGA_W{1'b0}};
    res_rob_d   = {NWR * DEPTH * ROB_W{1'b0}};
    for (shift_port = 0; shift_port < NWR; shift_port = shift_port + 1) begin
      for (shift_entry = 0; shift_entry < DEPTH - 1; shift_entry = shift_entry + 1) begin
        res_valid_d[shift_port*DEPTH+shift_entry] = res_valid_q[shift_port*DEPTH+shift_entry+1];
        res_unit_d[(shift_port*DEPTH+shift_entry)*UNIT_W+:UNIT_W] =
            res_unit_q[(shift_port*DEPTH+shift_entry+1)*UNIT_W+:UNIT_W];
        res_addr_d[(shift_port*DEPTH+shift_entry)*EGA_W+:EGA_W] =
            res_addr_q[(shift_port*DEPTH+shift_entry+1)*EGA_W+:EGA_W];
        res_rob_d[(shift_port*DEPTH+shift_entry)*ROB_W+:ROB_W] =
            res_rob_q[(shift_port*DEPTH+shift_entry+1)*ROB_W+:ROB_W];
      end
    end
    new_port  = {WPORT_W{1'b0}};
    new_entry = 0;
    for (new_unit = 0; new_unit < NUNIT; new_unit = new_unit + 1) begin
      if (gnt_o[new_unit] && req_wr_en_i[new_unit]) begin
        new_port = unit_wport[new_unit*WPORT_W+:WPORT_W];
        new_entry = new_port * DEPTH + unit_latency(new_unit) - 1;
        res_valid_d[new_entry] = 1'b1;
        res_unit_d[new_entry*UNIT_W+:UNIT_W] = new_unit[UNIT_W-1:0];
        res_addr_d[new_entry*EGA_W+:EGA_W] = req_wr_addr_i[new_unit*EGA_W+:EGA_W];
        res_rob_d[new_entry*ROB_W+:ROB_W] = req_rob_i[new_unit*ROB_W+:ROB_W];
      end
    end
  end

  // STATE
  reg [NRD-1:0] rd_valid_q;
  reg [NRD*NEG-1:0] rd_sel_q;
  reg [NRD*EGA_W-1:0] rd_addr_q;
  reg [NRD-1:0] rd_chk_q;
  reg [NSLOT*NSRC-1:0] opd_src_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= {NWR * DEPTH{1'b0}};
      res_unit_q <= {NWR * DEPTH * UNIT_W{1'b0}};
      res_addr_q <= {NWR * DEPTH * EGA_W{1'b0}};
      res_rob_q <= {NWR * DEPTH * ROB_W{1'b0}};
      rd_valid_q <= {NRD{1'b0}};
      rd_sel_q <= {NRD * NEG{1'b0}};
      rd_addr_q <= {NRD * EGA_W{1'b0}};
      rd_chk_q <= {NRD{1'b0}};
      opd_src_q <= {NSLOT * NSRC{1'b0}};
    end else begin
      res_valid_q <= res_valid_d;
      res_unit_q <= res_unit_d;
      res_addr_q <= res_addr_d;
      res_rob_q <= res_rob_d;
      rd_valid_q <= rd_valid_d;
      rd_sel_q <= rd_sel_d;
      rd_addr_q <= rd_addr_d;
      rd_chk_q <= rd_chk_d;
      opd_src_q <= opd_src_d;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_sel_o   = rd_sel_q;
  assign rd_addr_o  = rd_addr_q;
  assign rd_chk_o   = rd_chk_q;
  assign opd_src_o  = opd_src_q;

  genvar due_port;
  generate
    for (due_port = 0; due_port < NWR; due_port = due_port + 1) begin : g_due
      assign due_valid_o[due_port] = res_valid_q[due_port*DEPTH];
      assign due_unit_o[due_port*UNIT_W+:UNIT_W] = res_unit_q[due_port*DEPTH*UNIT_W+:UNIT_W];
      assign due_addr_o[due_port*EGA_W+:EGA_W] = res_addr_q[due_port*DEPTH*EGA_W+:EGA_W];
      assign due_rob_o[due_port*ROB_W+:ROB_W] = res_rob_q[due_port*DEPTH*ROB_W+:ROB_W];
      assign next_valid_o[due_port] = res_valid_q[due_port*DEPTH+1];
      assign next_addr_o[due_port*EGA_W+:EGA_W] = res_addr_q[(due_port*DEPTH+1)*EGA_W+:EGA_W];
    end
  endgenerate

endmodule
