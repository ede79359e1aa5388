// Block-level invariants across the register file, scoreboard and commit.
/* verilator lint_off SYNCASYNCNET */
module rgv_top_chk #(
    parameter int NWR = 2,
    parameter int NEG = 128,
    parameter int EGA_W = 7,
    parameter int ROB_W = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   issue_valid_i,
    input logic                   issue_ready_o,
    input logic [           31:0] issue_insn_i,
    input logic [           31:0] issue_rs1_i,
    input logic [           31:0] issue_rs2_i,
    input logic [            2:0] issue_tag_i,
    input logic                   resp_valid_o,
    input logic                   resp_trap_o,
    input logic                   alloc_valid,
    input logic [      ROB_W-1:0] rob_tail,
    input logic [        NWR-1:0] wp_valid,
    input logic [  NWR*EGA_W-1:0] wp_addr,
    input logic [  NWR*ROB_W-1:0] wp_rob,
    input logic                   rd_guard_fail,
    input logic                   vrf_clear_busy
);

  localparam int ROB_DEPTH = 1 << ROB_W;

  // Tests that deposit upsets on purpose turn off the checks that an upset
  // is expected to break.
  bit upsets;
  initial upsets = $test$plusargs("rgv_upsets");

  // ISSUE HANDSHAKE
  a_issue_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !issue_ready_o)
  else $error("issue_ready_o high in reset");

  // the scalar core's side: an offered instruction stays until it is taken,
  // except that it may be withdrawn once a trap response has been offered
  logic trap_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trap_seen_q <= 1'b0;
    else if (resp_valid_o && resp_trap_o) trap_seen_q <= 1'b1;
    else if (issue_valid_i && issue_ready_o) trap_seen_q <= 1'b0;
  end

  a_issue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && !issue_ready_o && !trap_seen_q
      && !(resp_valid_o && resp_trap_o) |=> issue_valid_i
      && $stable({issue_insn_i, issue_rs1_i, issue_rs2_i, issue_tag_i}))
  else $error("instruction withdrawn or changed before it was accepted");

  a_issue_ready_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_clear_busy |-> !issue_ready_o)
  else $error("issue_ready_o high during the register-file clear");

  // WRITE ONCE
  // Every destination element group is written at most once by the instruction
  // that holds a ROB entry, from its allocation to the next one of that entry.
  logic [NEG-1:0] written_q[ROB_DEPTH];
  logic           write_twice;

  always_comb begin
    write_twice = 1'b0;
    for (int port = 0; port < NWR; port++) begin
      if (wp_valid[port] && written_q[wp_rob[port*ROB_W+:ROB_W]][wp_addr[port*EGA_W+:EGA_W]]) begin
        write_twice = 1'b1;
      end
    end
    if (wp_valid == {NWR{1'b1}} && wp_addr[0+:EGA_W] == wp_addr[EGA_W+:EGA_W]) begin
      write_twice = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < ROB_DEPTH; entry++) written_q[entry] <= '0;
    end else begin
      for (int port = 0; port < NWR; port++) begin
        if (wp_valid[port]) written_q[wp_rob[port*ROB_W+:ROB_W]][wp_addr[port*EGA_W+:EGA_W]] <= 1'b1;
      end
      if (alloc_valid) written_q[rob_tail] <= '0;
    end
  end

  a_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_twice)
  else $error("an element group written twice by one instruction");

  // CONSUMER AFTER PRODUCER
  // The read stage's guard vote fails only when a checked source is read
  // before its producer wrote it.
  a_no_early_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upsets) !rd_guard_fail)
  else $error("an element group read before its producer wrote it");

endmodule

bind rgv_top rgv_top_chk u_top_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_valid_i (issue_valid_i),
    .issue_ready_o (issue_ready_o),
    .issue_insn_i  (issue_insn_i),
    .issue_rs1_i   (issue_rs1_i),
    .issue_rs2_i   (issue_rs2_i),
    .issue_tag_i   (issue_tag_i),
    .resp_valid_o  (resp_valid_o),
    .resp_trap_o   (resp_trap_o),
    .alloc_valid   (alloc_valid),
    .rob_tail      (rob_tail),
    .wp_valid      (wp_valid),
    .wp_addr       (wp_addr),
    .wp_rob        (wp_rob),
    .rd_guard_fail (u_vrf.rd_guard_rd),
    .vrf_clear_busy(vrf_clear_busy)
);
