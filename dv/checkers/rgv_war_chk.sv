// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_war_chk #(
    parameter int VALID_W  = 6,
    parameter int RECROB_W = 18
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [ 3*VALID_W-1:0] copy_valid_i,
    input logic [3*RECROB_W-1:0] copy_rob_i
);

  // The testbench sets copy_upset in the cycle it flips one copy, and the
  // next edge, which repairs the copies, clears it.
  bit copy_upset;
  always_ff @(posedge clk_i) copy_upset <= 1'b0;

  logic agree;
  assign agree = copy_valid_i[0+:VALID_W] == copy_valid_i[VALID_W+:VALID_W] &&
      copy_valid_i[VALID_W+:VALID_W] == copy_valid_i[2*VALID_W+:VALID_W] &&
      copy_rob_i[0+:RECROB_W] == copy_rob_i[RECROB_W+:RECROB_W] &&
      copy_rob_i[RECROB_W+:RECROB_W] == copy_rob_i[2*RECROB_W+:RECROB_W];

  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy_upset |-> agree)
  else $error("WAR record copies disagree");

  // Deposits land at falling edges, so at every falling edge the copies must
  // already agree again. The gate's use of the vote is checked against records of
  // its own by rgv_ctx_chk (a_war_gate), which runs under upsets too.
  a_repaired :
  assert property (@(negedge clk_i) disable iff (!rst_ni) agree)
  else $error("WAR record copies still differ one edge after an upset");

endmodule

bind rgv_war rgv_war_chk #(
    .VALID_W (VALID_W),
    .RECROB_W(RECROB_W)
) u_war_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .copy_valid_i(copy_valid),
    .copy_rob_i  (copy_rob)
);
