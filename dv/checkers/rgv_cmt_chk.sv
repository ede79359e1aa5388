// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_cmt_chk #(
    parameter int DEPTH = 8,
    parameter int PTR_W = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             alloc_valid_i,
    input logic             rob_full_o,
    input logic             rob_empty_o,
    input logic             resp_valid_o,
    input logic             resp_ready_i,
    input logic [      2:0] resp_tag_o,
    input logic             resp_trap_o,
    input logic [     31:0] resp_data_o,
    input logic [      4:0] resp_cause_o,
    input logic [      8:0] resp_vstart_o,
    input logic             cmt_valid_o,
    input logic             cmt_trap_o,
    input logic             busy_o,
    input logic [PTR_W-1:0] head_q,
    input logic [PTR_W-1:0] tail_q,
    input logic [DEPTH-1:0] done_q
);

  logic [PTR_W-1:0] count;
  logic [     49:0] payload;
  assign count   = tail_q - head_q;
  assign payload = {resp_tag_o, resp_trap_o, resp_data_o, resp_cause_o, resp_vstart_o};

  // RESPONSE HANDSHAKE
  a_resp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o && !resp_ready_i |=> resp_valid_o)
  else $error("response withdrawn before it was taken");

  a_resp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o && !resp_ready_i |=> $stable(
      payload
  ))
  else $error("response changed before it was taken");

  a_resp_no_trap_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o && !resp_trap_o |-> resp_cause_o == '0 && resp_vstart_o == '0)
  else $error("cause or vstart set on a response without a trap");

  a_resp_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !resp_valid_o && !busy_o)
  else $error("response or busy high in reset");

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !rob_full_o)
  else $error("allocation into a full reorder buffer");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_valid_o |-> !rob_empty_o)
  else $error("commit from an empty reorder buffer");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= PTR_W'(DEPTH))
  else $error("reorder buffer holds more than its depth");

  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_empty_o == (count == '0) && rob_full_o == (count == PTR_W'(DEPTH)) && busy_o == !rob_empty_o)
  else $error("full, empty or busy disagrees with the occupancy");

  // COMMIT
  a_commit_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmt_valid_o == (resp_valid_o && resp_ready_i))
  else $error("commit without the response handshake");

  a_commit_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_valid_o |-> done_q[head_q[PTR_W-2:0]])
  else $error("commit of an entry that is not done");

  a_trap_discards :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_trap_o |=> rob_empty_o)
  else $error("entries younger than a trap were kept");

  a_trap_commits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmt_trap_o |-> cmt_valid_o && resp_trap_o)
  else $error("trap pulse without a trapping commit");

endmodule

bind rgv_cmt rgv_cmt_chk #(
    .DEPTH(RGV_ROB_DEPTH),
    .PTR_W(RGV_ROB_W + 1)
) u_cmt_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .rob_full_o   (rob_full_o),
    .rob_empty_o  (rob_empty_o),
    .resp_valid_o (resp_valid_o),
    .resp_ready_i (resp_ready_i),
    .resp_tag_o   (resp_tag_o),
    .resp_trap_o  (resp_trap_o),
    .resp_data_o  (resp_data_o),
    .resp_cause_o (resp_cause_o),
    .resp_vstart_o(resp_vstart_o),
    .cmt_valid_o  (cmt_valid_o),
    .cmt_trap_o   (cmt_trap_o),
    .busy_o       (busy_o),
    .head_q       (cmt_head_q),
    .tail_q       (cmt_tail_q),
    .done_q       (cmt_done_q)
);
