// Voted copies: every rising edge rewrites the three copies from their vote.
// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_copies_chk #(
    parameter int    W    = 1,
    parameter string NAME = "voted"
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [3*W-1:0] copies_i
);

  // DEPOSITS
  // The testbench adds every bit it flips in a copy to flips, as an exclusive
  // or, and never clears it. A deposit lands between two rising edges, so the
  // bits that changed since the last edge are the ones flipped since then.
  bit [3*W-1:0] flips = '0;
  bit [3*W-1:0] flips_q;
  logic [3*W-1:0] fresh;  // flipped since the last edge
  always_ff @(posedge clk_i) flips_q <= flips;
  assign fresh = flips ^ flips_q;

  // REPAIR
  // With the flips since the last edge taken back, the copies are what that
  // edge left, and those must agree whenever in the cycle a deposit landed.
  logic [3*W-1:0] left;
  assign left = copies_i ^ fresh;

  a_repaired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      left[0+:W] == left[W+:W] && left[W+:W] == left[2*W+:W])
  else $error("%m: %s copies differ after the edge that rewrote them from the vote", NAME);

endmodule
