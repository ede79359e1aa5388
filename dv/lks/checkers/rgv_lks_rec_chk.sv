// Recovery sequence: stop, restore writes in order, resume within its bound, and the fatal error.
// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_rec_chk #(
    parameter int STATE_W = 26
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [3*STATE_W-1:0] copies,
    input logic                 rec_take,
    input logic                 rec_raise,
    input logic                 rec_restore,
    input logic [          5:0] rec_wr_idx,
    input logic [          3:0] rec_retry,
    input logic                 rec_io_window,
    input logic                 rollback_o,
    input logic                 stop_o,
    input logic                 fatal_o,
    input logic [          2:0] fatal_cause_o,
    input logic [          1:0] epoch_o,
    input logic                 ckpt_ue_i,
    input logic                 stb_ue_i,
    input logic                 axi_drained_i,
    input logic [          3:0] regs_retry_limit_i,
    input logic                 rs_restart_o,
    input logic                 rs_wr_valid_o,
    input logic                 rs_resume_o
);

  localparam int RESTORE_WRITES = 40;
  localparam int RESUME_AGE = RESTORE_WRITES + 1;  // cycles from the stop cycle to the resume

  // VOTED COPIES
  rgv_copies_chk #(
      .W   (STATE_W),
      .NAME("recovery state")
  ) u_copies (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .copies_i(copies)
  );

  // SEQUENCE POSITION
  // Age counts from the stop cycle, or from the first cycle out of reset for the boot restore.
  int age;
  int writes;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age <= 0;
      writes <= 0;
    end else begin
      age <= rollback_o ? 0 : age + 1;
      if (rollback_o) writes <= 0;
      else if (rs_wr_valid_o) writes <= writes + 1;
    end
  end

  // STOP AND RESTORE ORDER
  a_stop_after_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rollback_o |=> stop_o && rs_restart_o && !rs_wr_valid_o)
  else $error("no stop in the cycle after a rollback start");

  a_first_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_o && !rec_take && !rec_raise |=> rs_wr_valid_o && rec_wr_idx == 6'd0)
  else $error("first restore write not in the cycle after the stop");

  a_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_wr_valid_o && rec_wr_idx < 6'd39 && !rec_take && !rec_raise |=>
      rs_wr_valid_o && rec_wr_idx == $past(
      rec_wr_idx
  ) + 6'd1)
  else $error("restore writes not one a cycle in increasing order");

  a_write_in_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_wr_valid_o |-> rs_restart_o)
  else $error("restore write outside restart");

  // RESUME
  a_resume_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_resume_o |-> writes == RESTORE_WRITES && rs_restart_o && !rs_wr_valid_o)
  else $error("resume before every restore write was presented");

  a_resume_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_resume_o |=> !rs_restart_o)
  else $error("restart still high after the resume");

  a_restart_ends_by_resume :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rs_restart_o |-> $past(
      rs_resume_o || !rs_restart_o
  ))
  else $error("restart ended without a resume");

  // Past the restore writes only a late drain may hold the resume back.
  a_resume_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_restore && age > RESUME_AGE |-> $past(
      !axi_drained_i
  ))
  else $error("restore lasts beyond its bound with memory drained");

  a_resume_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_restore && age >= RESUME_AGE && axi_drained_i && !rec_take && !rec_raise
      |-> rs_resume_o)
  else $error("drained restore does not resume");

  // RETRY LIMIT AND FATAL ERROR
  a_retry_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_take && rec_retry >= regs_retry_limit_i |=> fatal_o && fatal_cause_o == 3'd1)
  else $error("rollback source at the retry limit without the retry-limit fatal error");

  a_io_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_take && rec_io_window |=> fatal_o && fatal_cause_o != 3'd0)
  else $error("rollback source with an open I/O read did not raise the fatal error");

  a_ue_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ckpt_ue_i || stb_ue_i) |-> ##[1:8] fatal_o)
  else $error("uncorrectable word without the fatal error within 8 cycles");

  a_fatal_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_o |=> fatal_o && $stable(
      fatal_cause_o
  ))
  else $error("fatal error or its cause changed before reset");

  a_fatal_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fatal_o |-> rs_restart_o && !rs_wr_valid_o && !rs_resume_o && fatal_cause_o != 3'd0)
  else $error("core not held in restart during the fatal error");

  a_epoch_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_o != $past(
      epoch_o
  ) |-> $past(
      rollback_o || rec_raise
  ))
  else $error("epoch changed without a rollback or fatal error");

  a_epoch_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rollback_o |=> epoch_o != $past(epoch_o))
  else $error("rollback without a new epoch");

endmodule

bind rgv_lks_rec rgv_lks_rec_chk #(
    .STATE_W(STATE_W)
) u_rec_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .copies({u_state.g_copy[2].copy_q, u_state.g_copy[1].copy_q, u_state.g_copy[0].copy_q}),
    .rec_take(rec_take),
    .rec_raise(rec_raise),
    .rec_restore(rec_restore),
    .rec_wr_idx(rec_wr_idx),
    .rec_retry(rec_retry),
    .rec_io_window(rec_io_window),
    .rollback_o(rollback_o),
    .stop_o(stop_o),
    .fatal_o(fatal_o),
    .fatal_cause_o(fatal_cause_o),
    .epoch_o(epoch_o),
    .ckpt_ue_i(ckpt_ue_i),
    .stb_ue_i(stb_ue_i),
    .axi_drained_i(axi_drained_i),
    .regs_retry_limit_i(regs_retry_limit_i),
    .rs_restart_o(rs_restart_o),
    .rs_wr_valid_o(rs_wr_valid_o),
    .rs_resume_o(rs_resume_o)
);
