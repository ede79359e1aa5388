// APB4 registers of the lockstep controller: configuration, status, counters and interrupts.
`include "rgv_lks_widths.vh"

module rgv_lks_regs (
    input wire clk_i,
    input wire rst_ni,

    // APB4 subordinate
    input  wire                       psel_i,
    input  wire                       penable_i,
    input  wire                       pwrite_i,
    input  wire [`LKS_APB_ADDR_W-1:0] paddr_i,
    input  wire [      `LKS_XLEN-1:0] pwdata_i,
    input  wire [      `LKS_BE_W-1:0] pstrb_i,
    output wire                       pready_o,
    output wire [      `LKS_XLEN-1:0] prdata_o,
    output wire                       pslverr_o,

    // status and events
    input wire [`LKS_STATE_W-1:0] rec_state_i,
    input wire [`LKS_RETRY_W-1:0] rec_retry_i,
    input wire rec_src_log_i,  // a rollback source was taken, as rollback or fatal error
    input wire [`LKS_SRC_W-1:0] rec_src_i,
    input wire [`LKS_XLEN-1:0] rec_src_addr_i,
    input wire rec_rollback_i,
    input wire rec_fatal_set_i,
    input wire [`LKS_FATAL_W-1:0] rec_fatal_cause_i,
    input wire [`LKS_STB_CNT_W-1:0] stb_used_i,
    input wire ckpt_corrected_i,
    input wire stb_corrected_i,
    input wire axi_b_valid_i,
    input wire [1:0] axi_b_resp_i,
    input wire [`LKS_XLEN-1:0] stb_b_addr_i,

    // configuration
    output wire                    force_o,
    output wire                    io_en_o,
    output wire [`LKS_WADDR_W-1:0] io_base_o,
    output wire [`LKS_WADDR_W-1:0] io_mask_o,
    output wire [`LKS_RETRY_W-1:0] retry_limit_o,
    output wire                    irq_o
);

  `include "rgv_lks_defs.vh"

  localparam integer CNT_W = 32;
  localparam [CNT_W-1:0] CNT_TOP = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_TWO = 2;

  // ACCESS
  // PREADY rises in the first cycle after reset, so an access phase always ends in one cycle.
  reg regs_ready_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_ready_q <= 1'b0;
    end else begin
      regs_ready_q <= 1'b1;
    end
  end

  wire regs_access = psel_i && penable_i && regs_ready_q;

  // ADDRESS DECODE
  wire hit_id = paddr_i == LKS_REG_ID;
  wire hit_ctrl = paddr_i == LKS_REG_CTRL;
  wire hit_status = paddr_i == LKS_REG_STATUS;
  wire hit_retry_limit = paddr_i == LKS_REG_RETRY_LIMIT;
  wire hit_io_base = paddr_i == LKS_REG_IO_BASE;
  wire hit_io_mask = paddr_i == LKS_REG_IO_MASK;
  wire hit_irq_status = paddr_i == LKS_REG_IRQ_STATUS;
  wire hit_irq_enable = paddr_i == LKS_REG_IRQ_ENABLE;
  wire hit_cnt_fetch = paddr_i == LKS_REG_CNT_FETCH;
  wire hit_cnt_data = paddr_i == LKS_REG_CNT_DATA;
  wire hit_cnt_retire = paddr_i == LKS_REG_CNT_RETIRE;
  wire hit_cnt_rollback = paddr_i == LKS_REG_CNT_ROLLBACK;
  wire hit_cnt_corrected = paddr_i == LKS_REG_CNT_CORRECTED;
  wire hit_cnt_bus_error = paddr_i == LKS_REG_CNT_BUS_ERROR;
  wire hit_mismatch_addr = paddr_i == LKS_REG_MISMATCH_ADDR;
  wire hit_mismatch_info = paddr_i == LKS_REG_MISMATCH_INFO;
  wire hit_bus_error_addr = paddr_i == LKS_REG_BUS_ERROR_ADDR;
  wire hit_bus_error_info = paddr_i == LKS_REG_BUS_ERROR_INFO;
  wire hit_fatal_info = paddr_i == LKS_REG_FATAL_INFO;

  wire regs_mapped = hit_id || hit_ctrl || hit_status || hit_retry_limit || hit_io_base
      || hit_io_mask || hit_irq_status || hit_irq_enable || hit_cnt_fetch || hit_cnt_data
      || hit_cnt_retire || hit_cnt_rollback || hit_cnt_corrected || hit_cnt_bus_error
      || hit_mismatch_addr || hit_mismatch_info || hit_bus_error_addr || hit_bus_error_info
      || hit_fatal_info;

  wire regs_error = !regs_mapped || (pwrite_i && pstrb_i != {LKS_BE_W{1'b1}});
  wire regs_write = regs_access && pwrite_i && !regs_error;

  // CONFIGURATION
  reg regs_force_q;
  reg [LKS_RETRY_W-1:0] regs_retry_limit_q;
  reg [LKS_IRQ_EVENTS-1:0] regs_irq_enable_q;

  // A forced mismatch is requested only while the controller is running.
  wire regs_running = rec_state_i == LKS_STATE_RUN;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_force_q <= 1'b0;
      regs_retry_limit_q <= LKS_RETRY_LIMIT_RESET;
      regs_irq_enable_q <= {LKS_IRQ_EVENTS{1'b0}};
    end else begin
      regs_force_q <= regs_write && hit_ctrl && pwdata_i[LKS_CTRL_FORCE] && regs_running;
      if (regs_write && hit_retry_limit) regs_retry_limit_q <= pwdata_i[LKS_RETRY_W-1:0];
      if (regs_write && hit_irq_enable) regs_irq_enable_q <= pwdata_i[LKS_IRQ_EVENTS-1:0];
    end
  end

  // I/O WINDOW
  // The window decides whether a read may be performed on the main core's word
  // alone, so it is held in three voted copies: {IO_EN, IO_BASE, IO_MASK}.
  localparam integer IO_W = 1 + 2 * LKS_WADDR_W;
  wire [IO_W-1:0] regs_io;
  wire regs_io_en_q = regs_io[IO_W-1];
  wire [LKS_WADDR_W-1:0] regs_io_base_q = regs_io[LKS_WADDR_W+:LKS_WADDR_W];
  wire [LKS_WADDR_W-1:0] regs_io_mask_q = regs_io[0+:LKS_WADDR_W];
  wire [IO_W-1:0] regs_io_d = {
    (regs_write && hit_ctrl) ? pwdata_i[LKS_CTRL_IO_EN] : regs_io_en_q,
    (regs_write && hit_io_base) ? pwdata_i[LKS_XLEN-1:2] : regs_io_base_q,
    (regs_write && hit_io_mask) ? pwdata_i[LKS_XLEN-1:2] : regs_io_mask_q
  };

  // The checkers compare the copies themselves, so the disagreement flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  rgv_lks_tmr #(
      .W(IO_W)
  ) u_io (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(regs_io_d),
      .q_o(regs_io),
      .differ_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // INTERRUPT STATUS
  // An event in the cycle of a write of 1 to its bit wins over the clear.
  reg [LKS_IRQ_EVENTS-1:0] regs_irq_status_q;
  wire regs_bus_error = axi_b_valid_i && axi_b_resp_i[1];
  wire [LKS_IRQ_EVENTS-1:0] regs_irq_set = {
    rec_fatal_set_i, regs_bus_error, ckpt_corrected_i || stb_corrected_i, rec_rollback_i
  };
  wire [LKS_IRQ_EVENTS-1:0] regs_irq_clear = (regs_write && hit_irq_status) ?
      pwdata_i[LKS_IRQ_EVENTS-1:0] : {LKS_IRQ_EVENTS{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_irq_status_q <= {LKS_IRQ_EVENTS{1'b0}};
    end else begin
      regs_irq_status_q <= (regs_irq_status_q & ~regs_irq_clear) | regs_irq_set;
    end
  end

  assign irq_o = |(regs_irq_status_q & regs_irq_enable_q);

  // COUNTERS
  // A write of any value clears a counter, and an event in that cycle is lost.
  wire [1:0] regs_corrected_count = {1'b0, ckpt_corrected_i} + {1'b0, stb_corrected_i};
  wire regs_src_fetch = rec_src_log_i && rec_src_i == LKS_SRC_FETCH;
  wire regs_src_data = rec_src_log_i && rec_src_i == LKS_SRC_DATA;
  wire regs_src_retire = rec_src_log_i
      && (rec_src_i == LKS_SRC_RETIRE || rec_src_i == LKS_SRC_STORE_ORDER);

  function automatic [CNT_W-1:0] plus_one;
    input [CNT_W-1:0] count;
    begin
      plus_one = (count == CNT_TOP) ? CNT_TOP : count + CNT_ONE;
    end
  endfunction

  function automatic [CNT_W-1:0] plus_two;
    input [CNT_W-1:0] count;
    begin
      plus_two = (count >= CNT_TOP - CNT_ONE) ? CNT_TOP : count + CNT_TWO;
    end
  endfunction

  // The events come late from the recovery decision and the SECDED checks, so
  // every counter keeps its next values in registers of their own and an event
  // only selects one. The adders work on those registers, off the event path.
  reg [CNT_W-1:0] regs_cnt_fetch_q;
  reg [CNT_W-1:0] regs_cnt_data_q;
  reg [CNT_W-1:0] regs_cnt_retire_q;
  reg [CNT_W-1:0] regs_cnt_rollback_q;
  reg [CNT_W-1:0] regs_cnt_corrected_q;
  reg [CNT_W-1:0] regs_cnt_bus_error_q;
  reg [CNT_W-1:0] regs_plus_fetch_q;  // the count plus one, saturated
  reg [CNT_W-1:0] regs_plus_data_q;
  reg [CNT_W-1:0] regs_plus_retire_q;
  reg [CNT_W-1:0] regs_plus_rollback_q;
  reg [CNT_W-1:0] regs_plus_corrected_q;
  reg [CNT_W-1:0] regs_plus_two_corrected_q;  // the count plus two, saturated

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_cnt_fetch_q <= {CNT_W{1'b0}};
      regs_cnt_data_q <= {CNT_W{1'b0}};
      regs_cnt_retire_q <= {CNT_W{1'b0}};
      regs_cnt_rollback_q <= {CNT_W{1'b0}};
      regs_cnt_corrected_q <= {CNT_W{1'b0}};
      regs_cnt_bus_error_q <= {CNT_W{1'b0}};
      regs_plus_fetch_q <= CNT_ONE;
      regs_plus_data_q <= CNT_ONE;
      regs_plus_retire_q <= CNT_ONE;
      regs_plus_rollback_q <= CNT_ONE;
      regs_plus_corrected_q <= CNT_ONE;
      regs_plus_two_corrected_q <= CNT_TWO;
    end else begin
      if (regs_write && hit_cnt_fetch) begin
        regs_cnt_fetch_q  <= {CNT_W{1'b0}};
        regs_plus_fetch_q <= CNT_ONE;
      end else if (regs_src_fetch) begin
        regs_cnt_fetch_q  <= regs_plus_fetch_q;
        regs_plus_fetch_q <= plus_one(regs_plus_fetch_q);
      end
      if (regs_write && hit_cnt_data) begin
        regs_cnt_data_q  <= {CNT_W{1'b0}};
        regs_plus_data_q <= CNT_ONE;
      end else if (regs_src_data) begin
        regs_cnt_data_q  <= regs_plus_data_q;
        regs_plus_data_q <= plus_one(regs_plus_data_q);
      end
      if (regs_write && hit_cnt_retire) begin
        regs_cnt_retire_q  <= {CNT_W{1'b0}};
        regs_plus_retire_q <= CNT_ONE;
      end else if (regs_src_retire) begin
        regs_cnt_retire_q  <= regs_plus_retire_q;
        regs_plus_retire_q <= plus_one(regs_plus_retire_q);
      end
      if (regs_write && hit_cnt_rollback) begin
        regs_cnt_rollback_q  <= {CNT_W{1'b0}};
        regs_plus_rollback_q <= CNT_ONE;
      end else if (rec_rollback_i) begin
        regs_cnt_rollback_q  <= regs_plus_rollback_q;
        regs_plus_rollback_q <= plus_one(regs_plus_rollback_q);
      end
      if (regs_write && hit_cnt_corrected) begin
        regs_cnt_corrected_q <= {CNT_W{1'b0}};
        regs_plus_corrected_q <= CNT_ONE;
        regs_plus_two_corrected_q <= CNT_TWO;
      end else if (regs_corrected_count == 2'd2) begin
        regs_cnt_corrected_q <= regs_plus_two_corrected_q;
        regs_plus_corrected_q <= plus_one(regs_plus_two_corrected_q);
        regs_plus_two_corrected_q <= plus_two(regs_plus_two_corrected_q);
      end else if (regs_corrected_count == 2'd1) begin
        regs_cnt_corrected_q <= regs_plus_corrected_q;
        regs_plus_corrected_q <= regs_plus_two_corrected_q;
        regs_plus_two_corrected_q <= plus_one(regs_plus_two_corrected_q);
      end
      if (regs_write && hit_cnt_bus_error) begin
        regs_cnt_bus_error_q <= {CNT_W{1'b0}};
      end else begin
        regs_cnt_bus_error_q <= regs_bus_error ? plus_one(regs_cnt_bus_error_q) :
            regs_cnt_bus_error_q;
      end
    end
  end

  // LAST MISMATCH AND BUS ERROR
  reg [LKS_XLEN-1:0] regs_mismatch_addr_q;
  reg [LKS_SRC_W-1:0] regs_mismatch_src_q;
  reg [LKS_XLEN-1:0] regs_bus_error_addr_q;
  reg [1:0] regs_bus_error_resp_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_mismatch_addr_q  <= {LKS_XLEN{1'b0}};
      regs_mismatch_src_q   <= LKS_SRC_NONE;
      regs_bus_error_addr_q <= {LKS_XLEN{1'b0}};
      regs_bus_error_resp_q <= 2'b00;
    end else begin
      if (rec_src_log_i) begin
        regs_mismatch_addr_q <= rec_src_addr_i;
        regs_mismatch_src_q  <= rec_src_i;
      end
      if (regs_bus_error) begin
        regs_bus_error_addr_q <= stb_b_addr_i;
        regs_bus_error_resp_q <= axi_b_resp_i;
      end
    end
  end

  // READ DATA
  reg [LKS_XLEN-1:0] regs_rdata;
  always @* begin
    regs_rdata = {LKS_XLEN{1'b0}};
    if (hit_id) regs_rdata = LKS_ID_VALUE;
    if (hit_ctrl) regs_rdata[LKS_CTRL_IO_EN] = regs_io_en_q;
    if (hit_status) begin
      regs_rdata[1:0]  = rec_state_i;
      regs_rdata[7:4]  = rec_retry_i;
      regs_rdata[11:8] = stb_used_i;
    end
    if (hit_retry_limit) regs_rdata[LKS_RETRY_W-1:0] = regs_retry_limit_q;
    if (hit_io_base) regs_rdata[LKS_XLEN-1:2] = regs_io_base_q;
    if (hit_io_mask) regs_rdata[LKS_XLEN-1:2] = regs_io_mask_q;
    if (hit_irq_status) regs_rdata[LKS_IRQ_EVENTS-1:0] = regs_irq_status_q;
    if (hit_irq_enable) regs_rdata[LKS_IRQ_EVENTS-1:0] = regs_irq_enable_q;
    if (hit_cnt_fetch) regs_rdata = regs_cnt_fetch_q;
    if (hit_cnt_data) regs_rdata = regs_cnt_data_q;
    if (hit_cnt_retire) regs_rdata = regs_cnt_retire_q;
    if (hit_cnt_rollback) regs_rdata = regs_cnt_rollback_q;
    if (hit_cnt_corrected) regs_rdata = regs_cnt_corrected_q;
    if (hit_cnt_bus_error) regs_rdata = regs_cnt_bus_error_q;
    if (hit_mismatch_addr) regs_rdata = regs_mismatch_addr_q;
    if (hit_mismatch_info) regs_rdata[LKS_SRC_W-1:0] = regs_mismatch_src_q;
    if (hit_bus_error_addr) regs_rdata = regs_bus_error_addr_q;
    if (hit_bus_error_info) regs_rdata[1:0] = regs_bus_error_resp_q;
    if (hit_fatal_info) regs_rdata[LKS_FATAL_W-1:0] = rec_fatal_cause_i;
  end

  assign pready_o = regs_ready_q;
  assign prdata_o = (regs_access && !pwrite_i) ? regs_rdata : {LKS_XLEN{1'b0}};
  assign pslverr_o = regs_access && regs_error;
  assign force_o = regs_force_q;
  assign io_en_o = regs_io_en_q;
  assign io_base_o = regs_io_base_q;
  assign io_mask_o = regs_io_mask_q;
  assign retry_limit_o = regs_retry_limit_q;

endmodule
