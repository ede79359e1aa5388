// Lockstep and rollback controller for a pair of RV32IM cores: compare, golden state, store buffer and recovery.
`include "rgv_lks_widths.vh"

module rgv_lks_top (
    input  wire                 clk_i,
    input  wire                 rst_ni,
    input  wire [`LKS_XLEN-1:0] boot_addr_i,
    input  wire                 irq_external_i,
    input  wire                 irq_timer_i,
    input  wire                 irq_software_i,
    output wire                 main_rst_no,
    output wire                 shadow_rst_no,
    output wire                 irq_o,
    output wire                 fatal_o,

    // main core
    input  wire                       main_ireq_valid_i,
    output wire                       main_ireq_ready_o,
    input  wire [      `LKS_XLEN-1:0] main_ireq_addr_i,
    output wire                       main_irsp_valid_o,
    output wire [      `LKS_XLEN-1:0] main_irsp_data_o,
    output wire                       main_irsp_err_o,
    input  wire                       main_dreq_valid_i,
    output wire                       main_dreq_ready_o,
    input  wire [      `LKS_XLEN-1:0] main_dreq_addr_i,
    input  wire                       main_dreq_we_i,
    input  wire [      `LKS_BE_W-1:0] main_dreq_be_i,
    input  wire [      `LKS_XLEN-1:0] main_dreq_wdata_i,
    output wire                       main_drsp_valid_o,
    output wire [      `LKS_XLEN-1:0] main_drsp_data_o,
    output wire                       main_drsp_err_o,
    input  wire                       main_rt_valid_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_pc_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_insn_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_npc_i,
    input  wire                       main_rt_rd_we_i,
    input  wire [ `LKS_REG_IDX_W-1:0] main_rt_rd_idx_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_rd_val_i,
    input  wire                       main_rt_csr_we_i,
    input  wire [`LKS_CSR_ADDR_W-1:0] main_rt_csr_addr_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_csr_val_i,
    input  wire                       main_rt_store_i,
    input  wire                       main_rt_trap_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_cause_i,
    input  wire [      `LKS_XLEN-1:0] main_rt_tval_i,
    output wire                       main_irq_external_o,
    output wire                       main_irq_timer_o,
    output wire                       main_irq_software_o,
    output wire                       main_rs_restart_o,
    output wire                       main_rs_wr_valid_o,
    output wire                       main_rs_wr_csr_o,
    output wire [ `LKS_RS_ADDR_W-1:0] main_rs_wr_addr_o,
    output wire [      `LKS_XLEN-1:0] main_rs_wr_data_o,
    output wire                       main_rs_resume_o,
    output wire [      `LKS_XLEN-1:0] main_rs_pc_o,
    output wire                       main_io_en_o,
    output wire [      `LKS_XLEN-1:0] main_io_base_o,
    output wire [      `LKS_XLEN-1:0] main_io_mask_o,

    // shadow core
    input  wire                       shadow_ireq_valid_i,
    output wire                       shadow_ireq_ready_o,
    input  wire [      `LKS_XLEN-1:0] shadow_ireq_addr_i,
    output wire                       shadow_irsp_valid_o,
    output wire [      `LKS_XLEN-1:0] shadow_irsp_data_o,
    output wire                       shadow_irsp_err_o,
    input  wire                       shadow_dreq_valid_i,
    output wire                       shadow_dreq_ready_o,
    input  wire [      `LKS_XLEN-1:0] shadow_dreq_addr_i,
    input  wire                       shadow_dreq_we_i,
    input  wire [      `LKS_BE_W-1:0] shadow_dreq_be_i,
    input  wire [      `LKS_XLEN-1:0] shadow_dreq_wdata_i,
    output wire                       shadow_drsp_valid_o,
    output wire [      `LKS_XLEN-1:0] shadow_drsp_data_o,
    output wire                       shadow_drsp_err_o,
    input  wire                       shadow_rt_valid_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_pc_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_insn_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_npc_i,
    input  wire                       shadow_rt_rd_we_i,
    input  wire [ `LKS_REG_IDX_W-1:0] shadow_rt_rd_idx_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_rd_val_i,
    input  wire                       shadow_rt_csr_we_i,
    input  wire [`LKS_CSR_ADDR_W-1:0] shadow_rt_csr_addr_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_csr_val_i,
    input  wire                       shadow_rt_store_i,
    input  wire                       shadow_rt_trap_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_cause_i,
    input  wire [      `LKS_XLEN-1:0] shadow_rt_tval_i,
    output wire                       shadow_irq_external_o,
    output wire                       shadow_irq_timer_o,
    output wire                       shadow_irq_software_o,
    output wire                       shadow_rs_restart_o,
    output wire                       shadow_rs_wr_valid_o,
    output wire                       shadow_rs_wr_csr_o,
    output wire [ `LKS_RS_ADDR_W-1:0] shadow_rs_wr_addr_o,
    output wire [      `LKS_XLEN-1:0] shadow_rs_wr_data_o,
    output wire                       shadow_rs_resume_o,
    output wire [      `LKS_XLEN-1:0] shadow_rs_pc_o,
    output wire                       shadow_io_en_o,
    output wire [      `LKS_XLEN-1:0] shadow_io_base_o,
    output wire [      `LKS_XLEN-1:0] shadow_io_mask_o,

    // AXI4 manager
    output wire [`LKS_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `LKS_XLEN-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire [              2:0] m_axi_awprot,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [    `LKS_XLEN-1:0] m_axi_wdata,
    output wire [    `LKS_BE_W-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [`LKS_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    output wire [`LKS_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `LKS_XLEN-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire [              2:0] m_axi_arprot,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [`LKS_AXI_ID_W-1:0] m_axi_rid,
    input  wire [    `LKS_XLEN-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,

    // APB4 subordinate
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`LKS_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [      `LKS_XLEN-1:0] s_apb_pwdata,
    input  wire [      `LKS_BE_W-1:0] s_apb_pstrb,
    // Protection attributes do not change an access.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       s_apb_pready,
    output wire [      `LKS_XLEN-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr
);

  `include "rgv_lks_defs.vh"

  // BUNDLE WIDTHS
  localparam integer TO_CORE_W = 6 * LKS_XLEN + LKS_RS_ADDR_W + 14;  // controller outputs to a core
  localparam integer FROM_CORE_W = 10 * LKS_XLEN + LKS_BE_W + LKS_REG_IDX_W + LKS_CSR_ADDR_W + 8;
  localparam integer COPIES = LKS_COPIES;
  localparam integer COMPARED_W = FROM_CORE_W + COPIES * (LKS_EPOCH_W + 2);  // with the epoch and both handshakes

  // UNIT SIGNALS
  wire cmp_fetch_ev;
  wire cmp_data_ev;
  wire cmp_data_we;
  wire cmp_retire_ev;
  wire [LKS_XLEN-1:0] cmp_rt_pc;
  wire cmp_rt_rd_we;
  wire [LKS_REG_IDX_W-1:0] cmp_rt_rd_idx;
  wire cmp_rt_csr_we;
  wire [LKS_CSR_ADDR_W-1:0] cmp_rt_csr_addr;
  wire cmp_rt_store;
  wire cmp_rt_trap;
  wire [LKS_WORD_W-1:0] cmp_rt_pc_word;
  wire [LKS_WORD_W-1:0] cmp_rt_npc_word;
  wire [LKS_WORD_W-1:0] cmp_rt_rd_word;
  wire [LKS_WORD_W-1:0] cmp_rt_csr_word;
  wire [LKS_WORD_W-1:0] cmp_rt_cause_word;
  wire [LKS_WORD_W-1:0] cmp_rt_tval_word;
  wire cmp_mismatch;
  wire [LKS_SRC_W-1:0] cmp_mismatch_src;
  wire [LKS_XLEN-1:0] cmp_mismatch_addr;

  wire rec_src_any;
  wire rec_run;
  wire rec_stop;
  wire rec_fatal;
  wire rec_fatal_set;
  wire [LKS_EPOCH_W-1:0] rec_epoch;
  wire rec_boot;
  wire rec_rd_valid;
  wire [LKS_GOLD_IDX_W-1:0] rec_rd_idx;
  wire [LKS_STATE_W-1:0] rec_state;
  wire [LKS_RETRY_W-1:0] rec_retry;
  wire rec_rollback;
  wire rec_src_log;
  wire [LKS_SRC_W-1:0] rec_src;
  wire [LKS_XLEN-1:0] rec_src_addr;
  wire [LKS_FATAL_W-1:0] rec_fatal_cause;

  wire [LKS_XLEN-1:0] ckpt_rd_data;
  wire [LKS_XLEN-1:0] ckpt_npc;
  wire ckpt_ue;
  wire ckpt_corrected;

  wire stb_parity_err;
  wire stb_order_err;
  wire stb_full;
  wire [LKS_STB_CNT_W-1:0] stb_used;
  wire [LKS_STB_DEPTH-1:0] stb_busy;
  wire stb_ue;
  wire stb_corrected;
  wire stb_lu_valid;
  wire [LKS_LOOKUP_W-1:0] stb_lu_kind;
  wire [LKS_XLEN-1:0] stb_lu_data;
  wire [LKS_STB_DEPTH-1:0] stb_lu_hits;
  wire stb_wr_valid;
  wire [LKS_WADDR_W-1:0] stb_wr_waddr;
  wire [LKS_BE_W-1:0] stb_wr_be;
  wire [LKS_XLEN-1:0] stb_wr_data;
  wire [LKS_XLEN-1:0] stb_b_addr;

  wire axi_parity_err;
  wire axi_drained;
  wire axi_io_open;
  wire axi_st_valid;
  wire [LKS_WADDR_W-1:0] axi_st_waddr;
  wire [LKS_BE_W-1:0] axi_st_be;
  wire [LKS_XLEN-1:0] axi_st_data;
  wire axi_st_parity;
  wire axi_lu_valid;
  wire [LKS_WADDR_W-1:0] axi_lu_waddr;
  wire [LKS_BE_W-1:0] axi_lu_be;
  wire [LKS_STB_DEPTH-1:0] axi_lu_older;
  wire axi_wr_take;
  wire axi_b_valid;
  wire [1:0] axi_b_resp;

  wire regs_force;
  wire regs_io_en;
  wire [LKS_WADDR_W-1:0] regs_io_base;
  wire [LKS_WADDR_W-1:0] regs_io_mask;
  wire [LKS_RETRY_W-1:0] regs_retry_limit;

  // CORE RESETS
  rgv_lks_rstdly u_rstdly (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .main_rst_no(main_rst_no),
      .shadow_rst_no(shadow_rst_no)
  );

  // SHADOW CORE INPUTS
  // Every controller output of the main core reaches the shadow core D cycles later.
  wire [TO_CORE_W-1:0] top_to_main = {
    main_ireq_ready_o,
    main_irsp_valid_o,
    main_irsp_data_o,
    main_irsp_err_o,
    main_dreq_ready_o,
    main_drsp_valid_o,
    main_drsp_data_o,
    main_drsp_err_o,
    main_irq_external_o,
    main_irq_timer_o,
    main_irq_software_o,
    main_rs_restart_o,
    main_rs_wr_valid_o,
    main_rs_wr_csr_o,
    main_rs_wr_addr_o,
    main_rs_wr_data_o,
    main_rs_resume_o,
    main_rs_pc_o,
    main_io_en_o,
    main_io_base_o,
    main_io_mask_o
  };
  wire [TO_CORE_W-1:0] top_to_shadow;

  rgv_lks_delay #(
      .WIDTH(TO_CORE_W)
  ) u_delay_in (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(top_to_main),
      .data_o(top_to_shadow)
  );

  assign {
    shadow_ireq_ready_o,
    shadow_irsp_valid_o,
    shadow_irsp_data_o,
    shadow_irsp_err_o,
    shadow_dreq_ready_o,
    shadow_drsp_valid_o,
    shadow_drsp_data_o,
    shadow_drsp_err_o,
    shadow_irq_external_o,
    shadow_irq_timer_o,
    shadow_irq_software_o,
    shadow_rs_restart_o,
    shadow_rs_wr_valid_o,
    shadow_rs_wr_csr_o,
    shadow_rs_wr_addr_o,
    shadow_rs_wr_data_o,
    shadow_rs_resume_o,
    shadow_rs_pc_o,
    shadow_io_en_o,
    shadow_io_base_o,
    shadow_io_mask_o
  } = top_to_shadow;

  // MAIN CORE OUTPUTS TO THE COMPARE
  // The epoch and the handshakes decide what an event does, so they travel in three copies.
  wire top_ireq_fire = main_ireq_valid_i && main_ireq_ready_o;
  wire top_dreq_fire = main_dreq_valid_i && main_dreq_ready_o;
  wire [COMPARED_W-1:0] top_from_main = {
    {COPIES{rec_epoch}},
    {COPIES{top_ireq_fire}},
    {COPIES{top_dreq_fire}},
    main_ireq_valid_i,
    main_ireq_addr_i,
    main_dreq_valid_i,
    main_dreq_addr_i,
    main_dreq_we_i,
    main_dreq_be_i,
    main_dreq_wdata_i,
    main_rt_valid_i,
    main_rt_pc_i,
    main_rt_insn_i,
    main_rt_npc_i,
    main_rt_rd_we_i,
    main_rt_rd_idx_i,
    main_rt_rd_val_i,
    main_rt_csr_we_i,
    main_rt_csr_addr_i,
    main_rt_csr_val_i,
    main_rt_store_i,
    main_rt_trap_i,
    main_rt_cause_i,
    main_rt_tval_i
  };
  wire [COMPARED_W-1:0] top_from_main_late;

  rgv_lks_delay #(
      .WIDTH(COMPARED_W)
  ) u_delay_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(top_from_main),
      .data_o(top_from_main_late)
  );

  wire [COPIES*LKS_EPOCH_W-1:0] late_epoch;
  wire [COPIES-1:0] late_ireq_fire;
  wire [COPIES-1:0] late_dreq_fire;
  wire late_ireq_valid;
  wire [LKS_XLEN-1:0] late_ireq_addr;
  wire late_dreq_valid;
  wire [LKS_XLEN-1:0] late_dreq_addr;
  wire late_dreq_we;
  wire [LKS_BE_W-1:0] late_dreq_be;
  wire [LKS_XLEN-1:0] late_dreq_wdata;
  wire late_rt_valid;
  wire [LKS_XLEN-1:0] late_rt_pc;
  wire [LKS_XLEN-1:0] late_rt_insn;
  wire [LKS_XLEN-1:0] late_rt_npc;
  wire late_rt_rd_we;
  wire [LKS_REG_IDX_W-1:0] late_rt_rd_idx;
  wire [LKS_XLEN-1:0] late_rt_rd_val;
  wire late_rt_csr_we;
  wire [LKS_CSR_ADDR_W-1:0] late_rt_csr_addr;
  wire [LKS_XLEN-1:0] late_rt_csr_val;
  wire late_rt_store;
  wire late_rt_trap;
  wire [LKS_XLEN-1:0] late_rt_cause;
  wire [LKS_XLEN-1:0] late_rt_tval;

  assign {
    late_epoch,
    late_ireq_fire,
    late_dreq_fire,
    late_ireq_valid,
    late_ireq_addr,
    late_dreq_valid,
    late_dreq_addr,
    late_dreq_we,
    late_dreq_be,
    late_dreq_wdata,
    late_rt_valid,
    late_rt_pc,
    late_rt_insn,
    late_rt_npc,
    late_rt_rd_we,
    late_rt_rd_idx,
    late_rt_rd_val,
    late_rt_csr_we,
    late_rt_csr_addr,
    late_rt_csr_val,
    late_rt_store,
    late_rt_trap,
    late_rt_cause,
    late_rt_tval
  } = top_from_main_late;

  // COMPARE
  rgv_lks_cmp u_cmp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rec_epoch_i(rec_epoch),
      .main_epoch_i(late_epoch),
      .main_ireq_valid_i(late_ireq_valid),
      .main_ireq_fire_i(late_ireq_fire),
      .main_ireq_addr_i(late_ireq_addr),
      .main_dreq_valid_i(late_dreq_valid),
      .main_dreq_fire_i(late_dreq_fire),
      .main_dreq_addr_i(late_dreq_addr),
      .main_dreq_we_i(late_dreq_we),
      .main_dreq_be_i(late_dreq_be),
      .main_dreq_wdata_i(late_dreq_wdata),
      .main_rt_valid_i(late_rt_valid),
      .main_rt_pc_i(late_rt_pc),
      .main_rt_insn_i(late_rt_insn),
      .main_rt_npc_i(late_rt_npc),
      .main_rt_rd_we_i(late_rt_rd_we),
      .main_rt_rd_idx_i(late_rt_rd_idx),
      .main_rt_rd_val_i(late_rt_rd_val),
      .main_rt_csr_we_i(late_rt_csr_we),
      .main_rt_csr_addr_i(late_rt_csr_addr),
      .main_rt_csr_val_i(late_rt_csr_val),
      .main_rt_store_i(late_rt_store),
      .main_rt_trap_i(late_rt_trap),
      .main_rt_cause_i(late_rt_cause),
      .main_rt_tval_i(late_rt_tval),
      .shadow_ireq_valid_i(shadow_ireq_valid_i),
      .shadow_ireq_addr_i(shadow_ireq_addr_i),
      .shadow_dreq_valid_i(shadow_dreq_valid_i),
      .shadow_dreq_addr_i(shadow_dreq_addr_i),
      .shadow_dreq_we_i(shadow_dreq_we_i),
      .shadow_dreq_be_i(shadow_dreq_be_i),
      .shadow_dreq_wdata_i(shadow_dreq_wdata_i),
      .shadow_rt_valid_i(shadow_rt_valid_i),
      .shadow_rt_pc_i(shadow_rt_pc_i),
      .shadow_rt_insn_i(shadow_rt_insn_i),
      .shadow_rt_npc_i(shadow_rt_npc_i),
      .shadow_rt_rd_we_i(shadow_rt_rd_we_i),
      .shadow_rt_rd_idx_i(shadow_rt_rd_idx_i),
      .shadow_rt_rd_val_i(shadow_rt_rd_val_i),
      .shadow_rt_csr_we_i(shadow_rt_csr_we_i),
      .shadow_rt_csr_addr_i(shadow_rt_csr_addr_i),
      .shadow_rt_csr_val_i(shadow_rt_csr_val_i),
      .shadow_rt_store_i(shadow_rt_store_i),
      .shadow_rt_trap_i(shadow_rt_trap_i),
      .shadow_rt_cause_i(shadow_rt_cause_i),
      .shadow_rt_tval_i(shadow_rt_tval_i),
      .fetch_ev_o(cmp_fetch_ev),
      .data_ev_o(cmp_data_ev),
      .data_we_o(cmp_data_we),
      .retire_ev_o(cmp_retire_ev),
      .rt_pc_o(cmp_rt_pc),
      .rt_rd_we_o(cmp_rt_rd_we),
      .rt_rd_idx_o(cmp_rt_rd_idx),
      .rt_csr_we_o(cmp_rt_csr_we),
      .rt_csr_addr_o(cmp_rt_csr_addr),
      .rt_store_o(cmp_rt_store),
      .rt_trap_o(cmp_rt_trap),
      .rt_pc_word_o(cmp_rt_pc_word),
      .rt_npc_word_o(cmp_rt_npc_word),
      .rt_rd_word_o(cmp_rt_rd_word),
      .rt_csr_word_o(cmp_rt_csr_word),
      .rt_cause_word_o(cmp_rt_cause_word),
      .rt_tval_word_o(cmp_rt_tval_word),
      .mismatch_o(cmp_mismatch),
      .mismatch_src_o(cmp_mismatch_src),
      .mismatch_addr_o(cmp_mismatch_addr)
  );

  // GOLDEN STATE
  rgv_lks_ckpt u_ckpt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .boot_i(rec_boot),
      .boot_addr_i(boot_addr_i),
      .run_i(rec_run),
      .retire_ev_i(cmp_retire_ev),
      .src_any_i(rec_src_any),
      .rt_rd_we_i(cmp_rt_rd_we),
      .rt_rd_idx_i(cmp_rt_rd_idx),
      .rt_csr_we_i(cmp_rt_csr_we),
      .rt_csr_addr_i(cmp_rt_csr_addr),
      .rt_trap_i(cmp_rt_trap),
      .rt_pc_word_i(cmp_rt_pc_word),
      .rt_npc_word_i(cmp_rt_npc_word),
      .rt_rd_word_i(cmp_rt_rd_word),
      .rt_csr_word_i(cmp_rt_csr_word),
      .rt_cause_word_i(cmp_rt_cause_word),
      .rt_tval_word_i(cmp_rt_tval_word),
      .rd_valid_i(rec_rd_valid),
      .rd_idx_i(rec_rd_idx),
      .rd_data_o(ckpt_rd_data),
      .npc_o(ckpt_npc),
      .ue_o(ckpt_ue),
      .corrected_o(ckpt_corrected)
  );

  // RECOVERY
  rgv_lks_rec u_rec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .irq_external_i(irq_external_i),
      .irq_timer_i(irq_timer_i),
      .irq_software_i(irq_software_i),
      .cmp_mismatch_i(cmp_mismatch),
      .cmp_mismatch_src_i(cmp_mismatch_src),
      .cmp_mismatch_addr_i(cmp_mismatch_addr),
      .cmp_retire_ev_i(cmp_retire_ev),
      .cmp_rt_pc_i(cmp_rt_pc),
      .stb_order_err_i(stb_order_err),
      .axi_parity_err_i(axi_parity_err),
      .regs_force_i(regs_force),
      .regs_retry_limit_i(regs_retry_limit),
      .ckpt_npc_i(ckpt_npc),
      .ckpt_rd_data_i(ckpt_rd_data),
      .ckpt_ue_i(ckpt_ue),
      .stb_ue_i(stb_ue),
      .axi_drained_i(axi_drained),
      .axi_io_open_i(axi_io_open),
      .src_any_o(rec_src_any),
      .run_o(rec_run),
      .stop_o(rec_stop),
      .fatal_o(rec_fatal),
      .fatal_set_o(rec_fatal_set),
      .epoch_o(rec_epoch),
      .boot_o(rec_boot),
      .rd_valid_o(rec_rd_valid),
      .rd_idx_o(rec_rd_idx),
      .state_o(rec_state),
      .retry_o(rec_retry),
      .rollback_o(rec_rollback),
      .src_log_o(rec_src_log),
      .src_o(rec_src),
      .src_addr_o(rec_src_addr),
      .fatal_cause_o(rec_fatal_cause),
      .irq_external_o(main_irq_external_o),
      .irq_timer_o(main_irq_timer_o),
      .irq_software_o(main_irq_software_o),
      .rs_restart_o(main_rs_restart_o),
      .rs_wr_valid_o(main_rs_wr_valid_o),
      .rs_wr_csr_o(main_rs_wr_csr_o),
      .rs_wr_addr_o(main_rs_wr_addr_o),
      .rs_wr_data_o(main_rs_wr_data_o),
      .rs_resume_o(main_rs_resume_o),
      .rs_pc_o(main_rs_pc_o)
  );

  assign fatal_o = rec_fatal;

  // The main core learns the I/O window from the registers, as they hold it.
  assign main_io_en_o = regs_io_en;
  assign main_io_base_o = {regs_io_base, 2'b00};
  assign main_io_mask_o = {regs_io_mask, 2'b00};

  // STORE BUFFER
  rgv_lks_stb u_stb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axi_st_valid_i(axi_st_valid),
      .axi_st_waddr_i(axi_st_waddr),
      .axi_st_be_i(axi_st_be),
      .axi_st_data_i(axi_st_data),
      .axi_st_parity_i(axi_st_parity),
      .parity_err_o(stb_parity_err),
      .cmp_data_ev_i(cmp_data_ev),
      .cmp_data_we_i(cmp_data_we),
      .cmp_retire_ev_i(cmp_retire_ev),
      .cmp_rt_store_i(cmp_rt_store),
      .order_err_o(stb_order_err),
      .rec_src_any_i(rec_src_any),
      .rec_run_i(rec_run),
      .rec_stop_i(rec_stop),
      .rec_fatal_i(rec_fatal),
      .full_o(stb_full),
      .used_o(stb_used),
      .busy_o(stb_busy),
      .ue_o(stb_ue),
      .corrected_o(stb_corrected),
      .axi_lu_valid_i(axi_lu_valid),
      .axi_lu_waddr_i(axi_lu_waddr),
      .axi_lu_be_i(axi_lu_be),
      .axi_lu_older_i(axi_lu_older),
      .lu_valid_o(stb_lu_valid),
      .lu_kind_o(stb_lu_kind),
      .lu_data_o(stb_lu_data),
      .lu_hits_o(stb_lu_hits),
      .wr_valid_o(stb_wr_valid),
      .wr_waddr_o(stb_wr_waddr),
      .wr_be_o(stb_wr_be),
      .wr_data_o(stb_wr_data),
      .axi_wr_take_i(axi_wr_take),
      .axi_b_valid_i(axi_b_valid),
      .b_addr_o(stb_b_addr)
  );

  // AXI4 MANAGER
  rgv_lks_axi u_axi (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ireq_valid_i(main_ireq_valid_i),
      .ireq_ready_o(main_ireq_ready_o),
      .ireq_addr_i(main_ireq_addr_i),
      .irsp_valid_o(main_irsp_valid_o),
      .irsp_data_o(main_irsp_data_o),
      .irsp_err_o(main_irsp_err_o),
      .dreq_valid_i(main_dreq_valid_i),
      .dreq_ready_o(main_dreq_ready_o),
      .dreq_addr_i(main_dreq_addr_i),
      .dreq_we_i(main_dreq_we_i),
      .dreq_be_i(main_dreq_be_i),
      .dreq_wdata_i(main_dreq_wdata_i),
      .drsp_valid_o(main_drsp_valid_o),
      .drsp_data_o(main_drsp_data_o),
      .drsp_err_o(main_drsp_err_o),
      .m_axi_awid_o(m_axi_awid),
      .m_axi_awaddr_o(m_axi_awaddr),
      .m_axi_awlen_o(m_axi_awlen),
      .m_axi_awsize_o(m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awprot_o(m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o(m_axi_wdata),
      .m_axi_wstrb_o(m_axi_wstrb),
      .m_axi_wlast_o(m_axi_wlast),
      .m_axi_wvalid_o(m_axi_wvalid),
      .m_axi_wready_i(m_axi_wready),
      .m_axi_bid_i(m_axi_bid),
      .m_axi_bresp_i(m_axi_bresp),
      .m_axi_bvalid_i(m_axi_bvalid),
      .m_axi_bready_o(m_axi_bready),
      .m_axi_arid_o(m_axi_arid),
      .m_axi_araddr_o(m_axi_araddr),
      .m_axi_arlen_o(m_axi_arlen),
      .m_axi_arsize_o(m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arprot_o(m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i(m_axi_rid),
      .m_axi_rdata_i(m_axi_rdata),
      .m_axi_rresp_i(m_axi_rresp),
      .m_axi_rlast_i(m_axi_rlast),
      .m_axi_rvalid_i(m_axi_rvalid),
      .m_axi_rready_o(m_axi_rready),
      .cmp_fetch_ev_i(cmp_fetch_ev),
      .cmp_data_ev_i(cmp_data_ev),
      .rec_src_any_i(rec_src_any),
      .rec_run_i(rec_run),
      .rec_stop_i(rec_stop),
      .rec_fatal_i(rec_fatal),
      .regs_io_en_i(regs_io_en),
      .regs_io_base_i(regs_io_base),
      .regs_io_mask_i(regs_io_mask),
      .parity_err_o(axi_parity_err),
      .drained_o(axi_drained),
      .io_open_o(axi_io_open),
      .st_valid_o(axi_st_valid),
      .st_waddr_o(axi_st_waddr),
      .st_be_o(axi_st_be),
      .st_data_o(axi_st_data),
      .st_parity_o(axi_st_parity),
      .stb_parity_err_i(stb_parity_err),
      .stb_full_i(stb_full),
      .stb_busy_i(stb_busy),
      .lu_valid_o(axi_lu_valid),
      .lu_waddr_o(axi_lu_waddr),
      .lu_be_o(axi_lu_be),
      .lu_older_o(axi_lu_older),
      .stb_lu_valid_i(stb_lu_valid),
      .stb_lu_kind_i(stb_lu_kind),
      .stb_lu_data_i(stb_lu_data),
      .stb_lu_hits_i(stb_lu_hits),
      .stb_wr_valid_i(stb_wr_valid),
      .stb_wr_waddr_i(stb_wr_waddr),
      .stb_wr_be_i(stb_wr_be),
      .stb_wr_data_i(stb_wr_data),
      .wr_take_o(axi_wr_take),
      .b_valid_o(axi_b_valid),
      .b_resp_o(axi_b_resp)
  );

  // REGISTERS
  rgv_lks_regs u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(s_apb_psel),
      .penable_i(s_apb_penable),
      .pwrite_i(s_apb_pwrite),
      .paddr_i(s_apb_paddr),
      .pwdata_i(s_apb_pwdata),
      .pstrb_i(s_apb_pstrb),
      .pready_o(s_apb_pready),
      .prdata_o(s_apb_prdata),
      .pslverr_o(s_apb_pslverr),
      .rec_state_i(rec_state),
      .rec_retry_i(rec_retry),
      .rec_src_log_i(rec_src_log),
      .rec_src_i(rec_src),
      .rec_src_addr_i(rec_src_addr),
      .rec_rollback_i(rec_rollback),
      .rec_fatal_set_i(rec_fatal_set),
      .rec_fatal_cause_i(rec_fatal_cause),
      .stb_used_i(stb_used),
      .ckpt_corrected_i(ckpt_corrected),
      .stb_corrected_i(stb_corrected),
      .axi_b_valid_i(axi_b_valid),
      .axi_b_resp_i(axi_b_resp),
      .stb_b_addr_i(stb_b_addr),
      .force_o(regs_force),
      .io_en_o(regs_io_en),
      .io_base_o(regs_io_base),
      .io_mask_o(regs_io_mask),
      .retry_limit_o(regs_retry_limit),
      .irq_o(irq_o)
  );

endmodule
