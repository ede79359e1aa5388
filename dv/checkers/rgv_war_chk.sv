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

  localparam int RECORD_W = VALID_W + RECROB_W;

  // COPIES
  // Each copy is its valid bits, then its ROB indices above them. The
  // testbench records each flip of a copy in u_copies. The gate's use of the
  // vote is checked against records of its own by rgv_ctx_chk (a_war_gate),
  // which runs under upsets too.
  logic [3*RECORD_W-1:0] copies;
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      copies[c*RECORD_W+:RECORD_W] = {copy_rob_i[c*RECROB_W+:RECROB_W], copy_valid_i[c*VALID_W+:VALID_W]};
    end
  end

  rgv_copies_chk #(
      .W   (RECORD_W),
      .NAME("WAR record")
  ) u_copies (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .copies_i(copies)
  );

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
