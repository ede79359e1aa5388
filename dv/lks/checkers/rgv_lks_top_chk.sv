// Core ports seen from the controller: handshakes, restart, the shadow's delayed copy and detection time.
// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_top_chk #(
    parameter int DELAY = 2,
    parameter int TO_CORE_W = 153
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 main_rst_no,
    input logic                 shadow_rst_no,
    input logic [          2:0] irq_i,
    input logic [          2:0] main_irq,
    input logic [TO_CORE_W-1:0] to_main,
    input logic [TO_CORE_W-1:0] to_shadow,
    input logic                 main_ireq_valid_i,
    input logic                 main_ireq_ready_o,
    input logic [         31:0] main_ireq_addr_i,
    input logic                 main_irsp_valid_o,
    input logic                 main_dreq_valid_i,
    input logic                 main_dreq_ready_o,
    input logic                 main_drsp_valid_o,
    input logic                 main_rt_valid_i,
    input logic                 main_rs_restart_o,
    input logic                 main_rs_wr_valid_o,
    input logic                 main_rs_resume_o,
    input logic                 shadow_ireq_valid_i,
    input logic [         31:0] shadow_ireq_addr_i,
    input logic                 shadow_dreq_valid_i,
    input logic                 shadow_rt_valid_i,
    input logic                 cmp_mismatch_q,
    input logic                 cmp_retire_ev_q,
    input logic [          1:0] cmp_epoch_q,
    input logic [          1:0] rec_epoch,
    input logic                 rec_src_any,
    input logic                 rec_run,
    input logic                 golden_write,
    input logic                 fatal_o
);

  // RESETS
  int out_of_reset;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset <= 0;
    else if (out_of_reset < 1000) out_of_reset <= out_of_reset + 1;
  end

  // Both resets are checked from the first edge at which the block reset is driven.
  a_main_reset :
  assert property (@(posedge clk_i) !$isunknown(rst_ni) |-> main_rst_no == rst_ni)
  else $error("main core reset does not follow the block reset");

  a_shadow_reset :
  assert property (@(posedge clk_i) !$isunknown(
      rst_ni
  ) |-> shadow_rst_no == (rst_ni && out_of_reset >= DELAY))
  else $error("shadow core reset not released D edges after the main core's");

  // CONTROLLER TO MAIN CORE
  a_response_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (main_irsp_valid_o || main_drsp_valid_o) |-> !main_rs_restart_o)
  else $error("response offered during restart");

  a_ready_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (main_ireq_ready_o || main_dreq_ready_o) |-> rec_run && !main_rs_restart_o)
  else $error("request accepted while not running");

  a_restore_write_in_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) main_rs_wr_valid_o |-> main_rs_restart_o)
  else $error("restore write outside restart");

  a_resume_last_of_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      main_rs_resume_o |-> main_rs_restart_o ##1 !main_rs_restart_o && !main_rs_resume_o)
  else $error("resume not one cycle and the last of the restart");

  a_restart_ends_by_resume :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      main_rs_restart_o
  ) |-> $past(
      main_rs_resume_o
  ))
  else $error("restart fell without a resume");

  // PAST VALUES
  // Kept here as explicit registers, sampled at every edge, reset or not.
  logic [2:0] irq_late;
  logic [TO_CORE_W-1:0] to_main_late[DELAY];
  logic [34:0] main_late[DELAY];
  always_ff @(posedge clk_i) begin
    irq_late <= irq_i;
    to_main_late[0] <= to_main;
    main_late[0] <= {main_ireq_valid_i, main_dreq_valid_i, main_rt_valid_i, main_ireq_addr_i};
    for (int stage = 1; stage < DELAY; stage++) begin
      to_main_late[stage] <= to_main_late[stage-1];
      main_late[stage] <= main_late[stage-1];
    end
  end

  a_irq_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset >= 1 |-> main_irq == (rec_run ? irq_late : 3'b000))
  else $error("core interrupt lines do not follow the inputs a cycle later while running");

  a_fatal_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_o |=> fatal_o)
  else $error("fatal error dropped before reset");

  // SHADOW CORE
  a_shadow_delayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset >= DELAY |-> to_shadow == to_main_late[DELAY-1])
  else $error("shadow core inputs differ from the main core's D cycles earlier");

  // DETECTION TIME
  // A difference of the valid bits, or of the fetch address, presented by the
  // main core in cycle t is flagged in cycle t + D + 2.
  logic differ;
  assign differ = shadow_ireq_valid_i != main_late[DELAY-1][34]
      || shadow_dreq_valid_i != main_late[DELAY-1][33]
      || shadow_rt_valid_i != main_late[DELAY-1][32]
      || (shadow_ireq_valid_i && shadow_ireq_addr_i != main_late[DELAY-1][31:0]);

  a_detection_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset >= DELAY && differ |-> ##2 cmp_mismatch_q)
  else $error("difference not flagged D + 2 cycles after the main core presented it");

  // GOLDEN WRITES
  a_golden_current_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      golden_write |-> cmp_retire_ev_q && cmp_epoch_q == rec_epoch && !rec_src_any && rec_run)
  else
    $error(
        "golden state written by an event of an older epoch, in a rollback cycle or while not running"
    );

endmodule

bind rgv_lks_top rgv_lks_top_chk #(
    .DELAY(LKS_DELAY),
    .TO_CORE_W(TO_CORE_W)
) u_top_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .main_rst_no(main_rst_no),
    .shadow_rst_no(shadow_rst_no),
    .irq_i({irq_software_i, irq_timer_i, irq_external_i}),
    .main_irq({main_irq_software_o, main_irq_timer_o, main_irq_external_o}),
    .to_main(top_to_main),
    .to_shadow(top_to_shadow),
    .main_ireq_valid_i(main_ireq_valid_i),
    .main_ireq_ready_o(main_ireq_ready_o),
    .main_ireq_addr_i(main_ireq_addr_i),
    .main_irsp_valid_o(main_irsp_valid_o),
    .main_dreq_valid_i(main_dreq_valid_i),
    .main_dreq_ready_o(main_dreq_ready_o),
    .main_drsp_valid_o(main_drsp_valid_o),
    .main_rt_valid_i(main_rt_valid_i),
    .main_rs_restart_o(main_rs_restart_o),
    .main_rs_wr_valid_o(main_rs_wr_valid_o),
    .main_rs_resume_o(main_rs_resume_o),
    .shadow_ireq_valid_i(shadow_ireq_valid_i),
    .shadow_ireq_addr_i(shadow_ireq_addr_i),
    .shadow_dreq_valid_i(shadow_dreq_valid_i),
    .shadow_rt_valid_i(shadow_rt_valid_i),
    .cmp_mismatch_q(u_cmp.cmp_ev_mismatch),
    .cmp_retire_ev_q(u_cmp.cmp_ev_retire),
    .cmp_epoch_q(u_cmp.cmp_ev_epoch),
    .rec_epoch(rec_epoch),
    .rec_src_any(rec_src_any),
    .rec_run(rec_run),
    .golden_write(u_ckpt.ckpt_write),
    .fatal_o(fatal_o)
);
