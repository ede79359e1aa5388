module rgv_iq_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        issue_valid_i,
    input logic        issue_ready_o,
    input logic [31:0] issue_insn_i,
    input logic [ 2:0] issue_tag_i,
    input logic        flush_i,
    input logic        ds_fire_i,
    input logic        ds_valid_o,
    input logic [31:0] ds_insn_o,
    input logic [ 2:0] ds_tag_o
);

  localparam int SLOTS = 16;  // more than the queue and the dispatch register hold

  // ACCEPTED INSTRUCTIONS IN ORDER
  // An instruction taken in a flush cycle is discarded with the rest.
  logic [31:0] expect_insn[SLOTS];
  logic [ 2:0] expect_tag [SLOTS];
  logic [ 3:0] expect_head;
  logic [ 3:0] expect_tail;
  logic [ 4:0] expect_count;
  logic        accepted;
  logic        leaving;
  assign accepted = issue_valid_i && issue_ready_o && !flush_i;
  assign leaving  = ds_valid_o && ds_fire_i && !flush_i;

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
      if (leaving) expect_head <= expect_head + 1'b1;
      expect_count <= expect_count + 5'(accepted) - 5'(leaving);
    end
  end

  a_iq_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_count <= 5'd9)
  else $error("issue queue holds more than eight entries and the dispatch register");

  a_iq_nothing_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_o == (expect_count != '0))
  else $error("dispatch stage empty with accepted instructions pending, or full with none");

  a_iq_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaving |-> ds_insn_o == expect_insn[expect_head] && ds_tag_o == expect_tag[expect_head])
  else $error("instruction leaving the dispatch stage is not the oldest accepted one");

endmodule

bind rgv_iq rgv_iq_chk u_iq_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_valid_i(issue_valid_i),
    .issue_ready_o(issue_ready_o),
    .issue_insn_i (issue_insn_i),
    .issue_tag_i  (issue_tag_i),
    .flush_i      (flush_i),
    .ds_fire_i    (ds_fire_i),
    .ds_valid_o   (ds_valid_o),
    .ds_insn_o    (ds_insn_o),
    .ds_tag_o     (ds_tag_o)
);
