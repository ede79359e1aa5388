// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_sb_chk #(
    parameter int NREG = 32,
    parameter int EGS  = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        flush_i,
    input logic [3*NREG*(2*EGS+1)-1:0] copies_i,
    input logic [      2*NREG*EGS-1:0] pend_o,
    input logic                        fault_o
);

  localparam int ENTRY_W = 2 * EGS + 1;  // parity, then a 2-bit count per EG
  localparam int SB_W = NREG * ENTRY_W;

  // DEPOSITS
  // The unit bench deposits in almost every cycle and passes +rgv_upsets for
  // the whole run. The block's testbench records each flip of a copy in
  // u_copies, which excuses the copy checks until the next edge repairs it.
  // It sets count_upset for a deposit that can give a count of 3 before its
  // trap (a vote changed in two copies, an in-flight entry upset that lets a
  // third writer in), and the next flush clears it.
  bit upsets_allowed;
  bit count_upset;
  initial upsets_allowed = $test$plusargs("rgv_upsets");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_upset <= 1'b0;
    else if (flush_i) count_upset <= 1'b0;
  end

  rgv_copies_chk #(
      .W   (SB_W),
      .NAME("scoreboard")
  ) u_copies (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .copies_i(copies_i)
  );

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
  a_parity_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(upsets_allowed || u_copies.fresh != '0) |-> fail_a == '0 && fail_b == '0 && fail_c == '0)
  else $error("scoreboard entry fails parity");

  // VOTE
  // This holds also while upsets are deposited.
  logic [SB_W-1:0] majority;
  logic [2*NREG*EGS-1:0] vote_pend;
  logic count_full;
  assign majority = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  always_comb begin
    count_full = 1'b0;
    for (int r = 0; r < NREG; r++) begin
      vote_pend[r*2*EGS+:2*EGS] = majority[r*ENTRY_W+:2*EGS];
    end
    for (int x = 0; x < NREG * EGS; x++) begin
      if (pend_o[2*x+:2] == 2'd3) count_full = 1'b1;
    end
  end

  a_outvoted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_o == vote_pend)
  else $error("scoreboard outputs differ from the majority of the copies");

  // At most two writers of an EG are in flight, so a voted count of 3
  // follows only an upset in the scoreboard or the in-flight table.
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(upsets_allowed || count_upset) |-> !count_full)
  else $error("scoreboard count of 3 pending writes");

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
    .flush_i (flush_i),
    .copies_i(sb_copy_q),
    .pend_o  (pend_o),
    .fault_o (fault_o)
);
