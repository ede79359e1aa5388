module rgv_iq_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        issue_valid_i,
    input logic        issue_ready_o,
    input logic [31:0] issue_insn_i,
    input logic [ 2:0] issue_tag_i,
    input logic        flush_i,
    input logic        ds_free_i,
    input logic        in_valid_o,
    input logic [31:0] in_insn_o,
    input logic [ 2:0] in_tag_o,
    input logic        queue_busy_o
);

  localparam int SLOTS = 16;  // more than the queue holds

  // ACCEPTED INSTRUCTIONS IN ORDER
  // An instruction taken in a flush cycle is discarded with the rest.
  logic [31:0] expect_insn[SLOTS];
  logic [ 2:0] expect_tag [SLOTS];
  logic [ 3:0] expect_head;
  logic [ 3:0] expect_tail;
  logic [ 4:0] expect_count;
  logic        accepted;
  logic        pending;
  logic [31:0] oldest_insn;
  logic [ 2:0] oldest_tag;
  assign accepted = issue_valid_i && issue_ready_o && !flush_i;
  assign pending = expect_count != '0;
  assign oldest_insn = pending ? expect_insn[expect_head] : issue_insn_i;
  assign oldest_tag = pending ? expect_tag[expect_head] : issue_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_head  <= '0;
      expect_tail  <= '0;
      expect_count <= '0;
    end else if (flush_i) begin
      expect_head  <= '0;
      expect_tail  <= '0;
      expect_count <= '0;
    end else begin
      if (accepted) begin
        expect_insn[expect_tail] <= issue_insn_i;
        expect_tag[expect_tail]  <= issue_tag_i;
        expect_tail              <= expect_tail + 1'b1;
      end
      if (in_valid_o) expect_head <= expect_head + 1'b1;
      expect_count <= expect_count + 5'(accepted) - 5'(in_valid_o);
    end
  end

  a_iq_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_count <= 5'd8)
  else $error("issue queue holds more than eight entries");

  a_iq_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_busy_o == pending)
  else $error("issue queue busy flag disagrees with the accepted instructions still queued");

  a_iq_nothing_invented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_o |-> ds_free_i && !flush_i && (pending || accepted))
  else $error("instruction enters the dispatch stage with nothing accepted or the stage not free");

  a_iq_nothing_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_free_i && !flush_i && (pending || accepted) |-> in_valid_o)
  else $error("free dispatch stage left empty with an accepted instruction waiting");

  a_iq_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_o |-> in_insn_o == oldest_insn && in_tag_o == oldest_tag)
  else $error("instruction entering the dispatch stage is not the oldest accepted one");

endmodule

bind rgv_iq rgv_iq_chk u_iq_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_valid_i(issue_valid_i),
    .issue_ready_o(issue_ready_o),
    .issue_insn_i (issue_insn_i),
    .issue_tag_i  (issue_tag_i),
    .flush_i      (flush_i),
    .ds_free_i    (ds_free_i),
    .in_valid_o   (in_valid_o),
    .in_insn_o    (in_insn_o),
    .in_tag_o     (in_tag_o),
    .queue_busy_o (queue_busy_o)
);
