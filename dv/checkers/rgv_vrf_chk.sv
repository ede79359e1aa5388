// Bound checker for the register file: grants, read ports, write slots and the clear.
module rgv_vrf_chk #(
    parameter int NUNIT = 5,
    parameter int NRD   = 3,
    parameter int NWR   = 2,
    parameter int EGA_W = 7
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [          NUNIT-1:0] req_valid_i,
    input logic [      NUNIT*NRD-1:0] req_rd_en_i,
    input logic [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i,
    input logic [          NUNIT-1:0] req_wr_en_i,
    input logic [          NUNIT-1:0] gnt_o,
    input logic                       gnt_hold_i,
    input logic [            NWR-1:0] wp_valid_o,
    input logic [      NWR*EGA_W-1:0] wp_addr_o,
    input logic                       clear_busy_o
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared constants are included whole, so most of them are unused here.
  `include "rgv_defines.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int DEPTH = RGV_LAT_MAX;

  function automatic int unit_latency(int unit);
    case (unit)
      RGV_UNIT_MUL: return RGV_LAT_MUL;
      RGV_UNIT_RDP: return RGV_LAT_RDP;
      RGV_UNIT_LSU: return RGV_LAT_LSU;
      default: return RGV_LAT_ALU;
    endcase
  endfunction

  // ARRAY READS GRANTED THIS CYCLE
  // A read of an EG that a port writes in this cycle comes from the chain
  // register and takes no read port.
  int array_reads;

  always_comb begin
    array_reads = 0;
    for (int unit = 0; unit < NUNIT; unit++) begin
      for (int slot = 0; slot < NRD; slot++) begin
        logic chained;
        chained = 1'b0;
        for (int port = 0; port < NWR; port++) begin
          if (wp_valid_o[port]
              && wp_addr_o[port*EGA_W+:EGA_W] == req_rd_addr_i[(unit*NRD+slot)*EGA_W+:EGA_W])
            chained = 1'b1;
        end
        if (gnt_o[unit] && req_rd_en_i[unit*NRD+slot] && !chained) array_reads++;
      end
    end
  end

  // WRITES FALLING DUE, COUNTED FROM THE GRANTS
  int due_q[DEPTH];
  int due_d[DEPTH];
  int wp_count;

  always_comb begin
    for (int ahead = 0; ahead < DEPTH; ahead++)
    due_d[ahead] = (ahead + 1 < DEPTH) ? due_q[ahead+1] : 0;
    for (int unit = 0; unit < NUNIT; unit++) begin
      if (gnt_o[unit] && req_wr_en_i[unit]) due_d[unit_latency(unit)-1]++;
    end
    wp_count = $countones(wp_valid_o);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ahead = 0; ahead < DEPTH; ahead++) due_q[ahead] <= 0;
    end else begin
      due_q <= due_d;
    end
  end

  // CLEAR LENGTH
  int cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_q <= 0;
    else if (cycles_q < RGV_CLEAR_CYCLES + 1) cycles_q <= cycles_q + 1;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_hold_i |-> gnt_o == '0)
  else $error("grant during gnt_hold_i");

  // at most one write per port and cycle, so no two reservations share one
  for (genvar ahead = 0; ahead < DEPTH; ahead++) begin : g_slots
    a_write_slots :
    assert property (@(posedge clk_i) disable iff (!rst_ni) due_d[ahead] <= NWR)
    else $error("%0d writes reserved for one cycle", due_d[ahead]);
  end

  // a port writes exactly when a granted write falls due
  a_wp_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wp_count == due_q[0])
  else $error("%0d port writes, %0d due", wp_count, due_q[0]);

  a_wp_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&wp_valid_o) |-> wp_addr_o[0+:EGA_W] != wp_addr_o[EGA_W+:EGA_W])
  else $error("both ports write one EG");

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

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rgv_vrf rgv_vrf_chk #(
    .NUNIT(NUNIT),
    .NRD  (NRD),
    .NWR  (NWR),
    .EGA_W(EGA_W)
) u_vrf_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_rd_en_i  (req_rd_en_i),
    .req_rd_addr_i(req_rd_addr_i),
    .req_wr_en_i  (req_wr_en_i),
    .gnt_o        (gnt_o),
    .gnt_hold_i   (gnt_hold_i),
    .wp_valid_o   (wp_valid_o),
    .wp_addr_o    (wp_addr_o),
    .clear_busy_o (clear_busy_o)
);
