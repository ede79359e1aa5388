// Scoreboard: a pending-write count per EG with parity per register, held in three voted copies.
`include "rgv_widths.vh"

module rgv_sb #(
    parameter integer NREG    = 32,
    parameter integer EGS     = 4,
    parameter integer COUNT_W = 2,
    parameter integer NEG     = NREG * EGS
) (
    input  wire                           clk_i,
    input  wire                           rst_ni,
    input  wire                           flush_i,
    input  wire                           ds_valid_i,
    input  wire [                NEG-1:0] ds_inc_i,
    input  wire [           `RGV_NWR-1:0] wb_valid_i,
    input  wire [`RGV_NWR*`RGV_EGA_W-1:0] wb_addr_i,
    output wire [        NEG*COUNT_W-1:0] pend_o,      // stored state, without this cycle's updates
    output wire                           fault_o
);

  `include "rgv_defines.vh"

  // ENTRY LAYOUT
  localparam integer PARITY_BIT = EGS * COUNT_W;
  localparam integer ENTRY_W = PARITY_BIT + 1;
  localparam integer SB_W = NREG * ENTRY_W;
  localparam integer NCOPY = 3;

  wire [NCOPY*SB_W-1:0] sb_copy_q;

  // COPIES
  genvar copy_index;
  generate
    for (copy_index = 0; copy_index < NCOPY; copy_index = copy_index + 1) begin : g_copy
      (* keep_hierarchy = "yes" *)
      rgv_sb_copy #(
          .NREG(NREG),
          .EGS (EGS)
      ) u_copy (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .flush_i   (flush_i),
          .copies_i  (sb_copy_q),
          .ds_valid_i(ds_valid_i),
          .ds_inc_i  (ds_inc_i),
          .wb_valid_i(wb_valid_i),
          .wb_addr_i (wb_addr_i),
          .entry_o   (sb_copy_q[copy_index*SB_W+:SB_W])
      );
    end
  endgenerate

  // READ VOTE AND PARITY CHECK
  wire [NREG-1:0] sb_double_fail;

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < NREG; reg_index = reg_index + 1) begin : g_reg
      localparam integer BASE = reg_index * ENTRY_W;

      wire [ENTRY_W-1:0] copy_a = sb_copy_q[0*SB_W+BASE+:ENTRY_W];
      wire [ENTRY_W-1:0] copy_b = sb_copy_q[1*SB_W+BASE+:ENTRY_W];
      wire [ENTRY_W-1:0] copy_c = sb_copy_q[2*SB_W+BASE+:ENTRY_W];
      wire [PARITY_BIT-1:0] vote = (copy_a[PARITY_BIT-1:0] & copy_b[PARITY_BIT-1:0]) |
                                   (copy_a[PARITY_BIT-1:0] & copy_c[PARITY_BIT-1:0]) |
                                   (copy_b[PARITY_BIT-1:0] & copy_c[PARITY_BIT-1:0]);

      assign pend_o[reg_index*EGS*COUNT_W+:EGS*COUNT_W] = vote;

      wire fail_a = ^copy_a;
      wire fail_b = ^copy_b;
      wire fail_c = ^copy_c;
      assign sb_double_fail[reg_index] = (fail_a & fail_b) | (fail_a & fail_c) | (fail_b & fail_c);
    end
  endgenerate

  // FAULT REPORT
  reg sb_fault_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_fault_q <= 1'b0;
    end else begin
      sb_fault_q <= |sb_double_fail;
    end
  end

  assign fault_o = sb_fault_q;

endmodule
