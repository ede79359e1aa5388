// Recovery sequencer: rollback sources, stop, restore, resume, retry count, fatal error and boot.
`include "rgv_lks_widths.vh"

module rgv_lks_rec (
    input wire clk_i,
    input wire rst_ni,
    input wire irq_external_i,
    input wire irq_timer_i,
    input wire irq_software_i,

    // rollback sources
    input wire                    cmp_mismatch_i,
    input wire [  `LKS_SRC_W-1:0] cmp_mismatch_src_i,
    input wire [   `LKS_XLEN-1:0] cmp_mismatch_addr_i,
    input wire                    cmp_retire_ev_i,
    input wire [   `LKS_XLEN-1:0] cmp_rt_pc_i,
    input wire                    stb_order_err_i,
    input wire                    axi_parity_err_i,
    input wire                    regs_force_i,
    input wire [`LKS_RETRY_W-1:0] regs_retry_limit_i,

    // golden state and memory side
    input wire [`LKS_XLEN-1:0] ckpt_npc_i,
    input wire [`LKS_XLEN-1:0] ckpt_rd_data_i,
    input wire ckpt_ue_i,
    input wire stb_ue_i,
    input wire axi_drained_i,
    input wire axi_io_open_i,  // an I/O read's AR transfer is accepted in this cycle

    // to the units
    output wire                       src_any_o,
    output wire                       run_o,
    output wire                       stop_o,
    output wire                       fatal_o,
    output wire                       fatal_set_o,
    output wire [   `LKS_EPOCH_W-1:0] epoch_o,
    output wire                       boot_o,
    output wire                       rd_valid_o,
    output wire [`LKS_GOLD_IDX_W-1:0] rd_idx_o,
    output wire [   `LKS_STATE_W-1:0] state_o,
    output wire [   `LKS_RETRY_W-1:0] retry_o,
    output wire                       rollback_o,
    output wire                       src_log_o,
    output wire [     `LKS_SRC_W-1:0] src_o,
    output wire [      `LKS_XLEN-1:0] src_addr_o,
    output wire [   `LKS_FATAL_W-1:0] fatal_cause_o,

    // main core
    output wire                      irq_external_o,
    output wire                      irq_timer_o,
    output wire                      irq_software_o,
    output wire                      rs_restart_o,
    output wire                      rs_wr_valid_o,
    output wire                      rs_wr_csr_o,
    output wire [`LKS_RS_ADDR_W-1:0] rs_wr_addr_o,
    output wire [     `LKS_XLEN-1:0] rs_wr_data_o,
    output wire                      rs_resume_o,
    output wire [     `LKS_XLEN-1:0] rs_pc_o
);

  `include "rgv_lks_defs.vh"

  localparam [LKS_GOLD_IDX_W-1:0] LAST_WORD = LKS_GOLD_NPC[LKS_GOLD_IDX_W-1:0];
  localparam [LKS_GOLD_IDX_W-1:0] FIRST_CSR = LKS_GOLD_GPRS[LKS_GOLD_IDX_W-1:0];
  localparam [LKS_RETRY_W-1:0] RETRY_TOP = {LKS_RETRY_W{1'b1}};

  // VOTED STATE LAYOUT
  // The phase uses the STATUS.STATE codes. During a restore, index is the golden
  // word read in this cycle and write the word presented to the core.
  localparam integer IO_LSB = 0;
  localparam integer CAUSE_LSB = IO_LSB + 1;
  localparam integer RETRY_LSB = CAUSE_LSB + LKS_FATAL_W;
  localparam integer EPOCH_LSB = RETRY_LSB + LKS_RETRY_W;
  localparam integer WIDX_LSB = EPOCH_LSB + LKS_EPOCH_W;
  localparam integer WVALID_LSB = WIDX_LSB + LKS_GOLD_IDX_W;
  localparam integer IDX_LSB = WVALID_LSB + 1;
  localparam integer BOOT_LSB = IDX_LSB + LKS_GOLD_IDX_W;
  localparam integer STOP_LSB = BOOT_LSB + 1;
  localparam integer PHASE_LSB = STOP_LSB + 1;
  localparam integer STATE_W = PHASE_LSB + LKS_STATE_W;

  // out of reset: the boot restore from word 0
  localparam [STATE_W-1:0] STATE_RESET = {
    LKS_STATE_RESTORE,
    1'b0,
    1'b1,
    {LKS_GOLD_IDX_W{1'b0}},
    1'b0,
    {LKS_GOLD_IDX_W{1'b0}},
    {LKS_EPOCH_W{1'b0}},
    {LKS_RETRY_W{1'b0}},
    LKS_FATAL_NONE,
    1'b0
  };

  wire [STATE_W-1:0] rec_state;
  reg [STATE_W-1:0] rec_state_next;

  wire [LKS_STATE_W-1:0] rec_phase = rec_state[PHASE_LSB+:LKS_STATE_W];
  wire rec_stop = rec_state[STOP_LSB];
  wire rec_boot = rec_state[BOOT_LSB];
  wire [LKS_GOLD_IDX_W-1:0] rec_idx = rec_state[IDX_LSB+:LKS_GOLD_IDX_W];
  wire rec_wr_valid = rec_state[WVALID_LSB];
  wire [LKS_GOLD_IDX_W-1:0] rec_wr_idx = rec_state[WIDX_LSB+:LKS_GOLD_IDX_W];
  wire [LKS_EPOCH_W-1:0] rec_epoch = rec_state[EPOCH_LSB+:LKS_EPOCH_W];
  wire [LKS_RETRY_W-1:0] rec_retry = rec_state[RETRY_LSB+:LKS_RETRY_W];
  wire [LKS_FATAL_W-1:0] rec_cause = rec_state[CAUSE_LSB+:LKS_FATAL_W];
  wire rec_io_open = rec_state[IO_LSB];

  wire rec_run = rec_phase == LKS_STATE_RUN;
  wire rec_restore = rec_phase == LKS_STATE_RESTORE;
  wire rec_fatal = rec_phase == LKS_STATE_FATAL;

  // The checkers compare the copies themselves, so the disagreement flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  rgv_lks_tmr #(
      .W    (STATE_W),
      .RESET(STATE_RESET)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(rec_state_next),
      .q_o(rec_state),
      .differ_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SOURCES
  // The lowest code is recorded when several sources are flagged in one cycle.
  wire rec_src_any = cmp_mismatch_i || stb_order_err_i || axi_parity_err_i || regs_force_i;
  reg [LKS_SRC_W-1:0] rec_src;
  reg [LKS_XLEN-1:0] rec_src_addr;
  always @* begin
    rec_src = LKS_SRC_FORCED;
    rec_src_addr = ckpt_npc_i;
    if (cmp_mismatch_i) begin
      rec_src = cmp_mismatch_src_i;
      rec_src_addr = cmp_mismatch_addr_i;
    end else if (stb_order_err_i) begin
      rec_src = LKS_SRC_STORE_ORDER;
      rec_src_addr = cmp_rt_pc_i;
    end else if (axi_parity_err_i) begin
      rec_src = LKS_SRC_PARITY;
    end
  end

  // DECISION
  wire rec_take = rec_src_any && !rec_fatal;
  wire rec_retire = cmp_retire_ev_i && !rec_src_any && rec_run;
  wire rec_io_window = rec_io_open || axi_io_open_i;
  wire rec_retry_out = rec_retry >= regs_retry_limit_i;
  wire rec_fatal_retry = rec_take && rec_retry_out;
  wire rec_fatal_io = rec_take && rec_io_window;
  wire rec_fatal_golden = ckpt_ue_i && !rec_fatal;
  wire rec_fatal_stb = stb_ue_i && !rec_fatal;
  wire rec_raise = rec_fatal_retry || rec_fatal_io || rec_fatal_golden || rec_fatal_stb;
  wire rec_rollback = rec_take && !rec_raise;

  reg [LKS_FATAL_W-1:0] rec_raise_cause;
  always @* begin
    rec_raise_cause = LKS_FATAL_IO_LOST;
    if (rec_fatal_retry) begin
      rec_raise_cause = LKS_FATAL_RETRY;
    end else if (rec_fatal_golden) begin
      rec_raise_cause = LKS_FATAL_GOLDEN;
    end else if (rec_fatal_stb) begin
      rec_raise_cause = LKS_FATAL_STB;
    end
  end

  // RESTORE PROGRESS
  wire rec_reading_last = rec_idx >= LAST_WORD;
  // A source or a fatal error in the resume cycle holds the resume off and wins.
  wire rec_resume = rec_restore && rec_reading_last && !rec_wr_valid && axi_drained_i && !rec_take && !rec_raise;

  // NEXT STATE
  always @* begin
    rec_state_next = rec_state;
    rec_state_next[STOP_LSB] = 1'b0;
    rec_state_next[BOOT_LSB] = 1'b0;
    rec_state_next[WVALID_LSB] = 1'b0;
    rec_state_next[IO_LSB] = axi_io_open_i || (rec_io_open && !rec_retire);
    if (rec_retire) rec_state_next[RETRY_LSB+:LKS_RETRY_W] = {LKS_RETRY_W{1'b0}};

    if (rec_restore) begin
      rec_state_next[WVALID_LSB] = !rec_reading_last;
      rec_state_next[WIDX_LSB+:LKS_GOLD_IDX_W] = rec_idx;
      if (!rec_reading_last) rec_state_next[IDX_LSB+:LKS_GOLD_IDX_W] = rec_idx + 1'b1;
    end
    if (rec_resume) begin
      rec_state_next[PHASE_LSB+:LKS_STATE_W] = LKS_STATE_RUN;
    end

    // A fatal error also changes the epoch, so that no older event takes effect.
    if (rec_raise) begin
      rec_state_next[PHASE_LSB+:LKS_STATE_W] = LKS_STATE_FATAL;
      rec_state_next[CAUSE_LSB+:LKS_FATAL_W] = rec_raise_cause;
      rec_state_next[EPOCH_LSB+:LKS_EPOCH_W] = rec_epoch + 1'b1;
      rec_state_next[WVALID_LSB] = 1'b0;
    end else if (rec_rollback) begin
      rec_state_next[PHASE_LSB+:LKS_STATE_W] = LKS_STATE_RESTORE;
      rec_state_next[STOP_LSB] = 1'b1;
      rec_state_next[IDX_LSB+:LKS_GOLD_IDX_W] = {LKS_GOLD_IDX_W{1'b0}};
      rec_state_next[WVALID_LSB] = 1'b0;
      rec_state_next[EPOCH_LSB+:LKS_EPOCH_W] = rec_epoch + 1'b1;
      rec_state_next[IO_LSB] = 1'b0;
      if (rec_retry != RETRY_TOP) rec_state_next[RETRY_LSB+:LKS_RETRY_W] = rec_retry + 1'b1;
    end
  end

  // RESTORE WRITE ADDRESS
  function automatic [LKS_RS_ADDR_W-1:0] restore_addr;
    input [LKS_GOLD_IDX_W-1:0] index;
    integer word;
    begin
      word = {{(32 - LKS_GOLD_IDX_W) {1'b0}}, index};
      case (word)
        LKS_GOLD_MSTATUS: restore_addr = LKS_CSR_MSTATUS;
        LKS_GOLD_MIE: restore_addr = LKS_CSR_MIE;
        LKS_GOLD_MTVEC: restore_addr = LKS_CSR_MTVEC;
        LKS_GOLD_MSCRATCH: restore_addr = LKS_CSR_MSCRATCH;
        LKS_GOLD_MEPC: restore_addr = LKS_CSR_MEPC;
        LKS_GOLD_MCAUSE: restore_addr = LKS_CSR_MCAUSE;
        LKS_GOLD_MTVAL: restore_addr = LKS_CSR_MTVAL;
        LKS_GOLD_MINSTRET: restore_addr = LKS_CSR_MINSTRET;
        LKS_GOLD_MINSTRETH: restore_addr = LKS_CSR_MINSTRETH;
        default: begin
          restore_addr = {LKS_RS_ADDR_W{1'b0}};
          restore_addr[LKS_REG_IDX_W-1:0] = index[LKS_REG_IDX_W-1:0] + 1'b1;
        end
      endcase
    end
  endfunction

  // INTERRUPT LINES
  // The lines are registered once and reach the core only while running.
  reg [LKS_IRQ_W-1:0] rec_irq_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_irq_q <= {LKS_IRQ_W{1'b0}};
    end else begin
      rec_irq_q <= {irq_software_i, irq_timer_i, irq_external_i};
    end
  end

  assign irq_external_o = rec_run && rec_irq_q[LKS_IRQ_EXT];
  assign irq_timer_o = rec_run && rec_irq_q[LKS_IRQ_TIMER];
  assign irq_software_o = rec_run && rec_irq_q[LKS_IRQ_SOFT];

  // OUTPUTS
  assign src_any_o = rec_src_any;
  assign run_o = rec_run;
  assign stop_o = rec_restore && rec_stop;
  assign fatal_o = rec_fatal;
  assign fatal_set_o = rec_raise;
  assign epoch_o = rec_epoch;
  assign boot_o = rec_boot;
  assign rd_valid_o = rec_restore;
  assign rd_idx_o = rec_idx;
  assign state_o = rec_phase;
  assign retry_o = rec_retry;
  assign rollback_o = rec_rollback;
  assign src_log_o = rec_rollback || rec_fatal_retry || rec_fatal_io;
  assign src_o = rec_src;
  assign src_addr_o = rec_src_addr;
  assign fatal_cause_o = rec_cause;

  assign rs_restart_o = !rec_run;
  assign rs_wr_valid_o = rec_restore && rec_wr_valid;
  assign rs_wr_csr_o = rec_wr_idx >= FIRST_CSR;
  assign rs_wr_addr_o = restore_addr(rec_wr_idx);
  assign rs_wr_data_o = ckpt_rd_data_i;
  assign rs_resume_o = rec_resume;
  assign rs_pc_o = ckpt_rd_data_i;

endmodule
