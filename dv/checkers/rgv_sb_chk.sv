// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_sb_chk #(
    parameter int NREG = 32,
    parameter int EGS  = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [3*NREG*(EGS+5)-1:0] copies_i,
    input logic                      fault_o
);

  localparam int ENTRY_W = EGS + 5;  // parity, valid, 3-bit tag, ready bits
  localparam int SB_W = NREG * ENTRY_W;

  // Tests that deposit upsets into the copies pass +rgv_upsets, which turns
  // off the checks on stored state and keeps the fault report checks.
  bit upsets_allowed;
  initial upsets_allowed = $test$plusargs("rgv_upsets");

  logic [SB_W-1:0] copy_a;
  logic [SB_W-1:0] copy_b;
  logic [SB_W-1:0] copy_c;
  assign copy_a = copies_i[0*SB_W+:SB_W];
  assign copy_b = copies_i[1*SB_W+:SB_W];
  assign copy_c = copies_i[2*SB_W+:SB_W];

  // PARITY OF EVERY STORED ENTRY
  logic [NREG-1:0] fail_a;
  logic [NREG-1:0] fail_b;
  logic [NREG-1:0] fail_c;
  logic [NREG-1:0] fail_two;
  always_comb begin
    for (int r = 0; r < NREG; r++) begin
      fail_a[r]   = ^copy_a[r*ENTRY_W+:ENTRY_W];
      fail_b[r]   = ^copy_b[r*ENTRY_W+:ENTRY_W];
      fail_c[r]   = ^copy_c[r*ENTRY_W+:ENTRY_W];
      fail_two[r] = (int'(fail_a[r]) + int'(fail_b[r]) + int'(fail_c[r])) >= 2;
    end
  end

  // STORED STATE
  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upsets_allowed)
      copy_a == copy_b && copy_b == copy_c)
  else $error("scoreboard copies disagree");

  a_parity_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upsets_allowed)
      fail_a == '0 && fail_b == '0 && fail_c == '0)
  else $error("scoreboard entry fails parity");

  // FAULT REPORT
  a_fault_raised :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|fail_two) |=> fault_o)
  else $error("two copies failed parity on one register without a fault report");

  a_fault_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|fail_two) |=> !fault_o)
  else $error("fault reported without two copies failing parity on one register");

  a_fault_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !fault_o)
  else $error("fault report high in reset");

endmodule

bind rgv_sb rgv_sb_chk #(
    .NREG(NREG),
    .EGS (EGS)
) u_sb_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .copies_i(sb_copy_q),
    .fault_o (fault_o)
);
