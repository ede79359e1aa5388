// Compare events: each comes from a main-core handshake two cycles earlier and from the current epoch.
// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_cmp_chk #(
    parameter int EV_W = 30
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3*EV_W-1:0] event_copies,
    input logic [1:0] rec_epoch_i,
    input logic [1:0] cmp_ev_epoch,
    input logic [2:0] main_ireq_fire_i,
    input logic [2:0] main_dreq_fire_i,
    input logic main_dreq_we_i,
    input logic main_rt_valid_i,
    input logic fetch_ev_o,
    input logic data_ev_o,
    input logic data_we_o,
    input logic retire_ev_o,
    input logic mismatch_o,
    input logic [2:0] mismatch_src_o
);

  // VOTED COPIES
  rgv_copies_chk #(
      .W   (EV_W),
      .NAME("compare result")
  ) u_copies (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .copies_i(event_copies)
  );

  // HANDSHAKES
  logic ifire;
  logic dfire;
  assign ifire = (main_ireq_fire_i[0] && main_ireq_fire_i[1]) || (main_ireq_fire_i[0] && main_ireq_fire_i[2])
      || (main_ireq_fire_i[1] && main_ireq_fire_i[2]);
  assign dfire = (main_dreq_fire_i[0] && main_dreq_fire_i[1]) || (main_dreq_fire_i[0] && main_dreq_fire_i[2])
      || (main_dreq_fire_i[1] && main_dreq_fire_i[2]);

  // EVENTS FROM HANDSHAKES
  a_fetch_from_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_ev_o |-> $past(ifire, 2))
  else $error("fetch event without a main-core fetch handshake");

  a_data_from_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_ev_o |-> $past(
      dfire, 2
  ) && data_we_o == $past(
      main_dreq_we_i, 2
  ))
  else $error("data event without a main-core data handshake of the same kind");

  a_retire_from_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ev_o |-> $past(main_rt_valid_i, 2))
  else $error("retirement event without a main-core record");

  // EPOCH
  a_current_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fetch_ev_o || data_ev_o || retire_ev_o || mismatch_o) |-> cmp_ev_epoch == rec_epoch_i)
  else $error("event or mismatch of an older epoch passed the filter");

  a_mismatch_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mismatch_o |-> mismatch_src_o inside {3'd1, 3'd2, 3'd3})
  else $error("mismatch with a source code outside the three groups");

endmodule

bind rgv_lks_cmp rgv_lks_cmp_chk #(
    .EV_W(EV_W)
) u_cmp_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .event_copies({u_event.g_copy[2].copy_q, u_event.g_copy[1].copy_q, u_event.g_copy[0].copy_q}),
    .rec_epoch_i(rec_epoch_i),
    .cmp_ev_epoch(cmp_ev_epoch),
    .main_ireq_fire_i(main_ireq_fire_i),
    .main_dreq_fire_i(main_dreq_fire_i),
    .main_dreq_we_i(main_dreq_we_i),
    .main_rt_valid_i(main_rt_valid_i),
    .fetch_ev_o(fetch_ev_o),
    .data_ev_o(data_ev_o),
    .data_we_o(data_we_o),
    .retire_ev_o(retire_ev_o),
    .mismatch_o(mismatch_o),
    .mismatch_src_o(mismatch_src_o)
);
