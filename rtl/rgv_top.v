// Raglan-VPU top level: issue, register file, scoreboard, execution units and commit.
`include "rgv_widths.vh"

module rgv_top (
    input  wire                        clk_i,
    input  wire                        rst_ni,
    // issue port
    input  wire                        issue_valid_i,
    output wire                        issue_ready_o,
    input  wire [     `RGV_INSN_W-1:0] issue_insn_i,
    input  wire [       `RGV_XLEN-1:0] issue_rs1_i,
    input  wire [       `RGV_XLEN-1:0] issue_rs2_i,
    input  wire [      `RGV_TAG_W-1:0] issue_tag_i,
    // response port
    output wire                        resp_valid_o,
    input  wire                        resp_ready_i,
    output wire [      `RGV_TAG_W-1:0] resp_tag_o,
    output wire                        resp_trap_o,
    output wire [       `RGV_XLEN-1:0] resp_data_o,
    output wire [    `RGV_CAUSE_W-1:0] resp_cause_o,
    output wire [   `RGV_VSTART_W-1:0] resp_vstart_o,
    output wire                        busy_o,
    // AXI4 manager
    output wire [   `RGV_AXI_ID_W-1:0] m_axi_awid,
    output wire [ `RGV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [  `RGV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `RGV_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RGV_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [       `RGV_EG_W-1:0] m_axi_wdata,
    output wire [   `RGV_EG_BYTES-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [   `RGV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [ `RGV_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [   `RGV_AXI_ID_W-1:0] m_axi_arid,
    output wire [ `RGV_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [  `RGV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `RGV_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RGV_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [   `RGV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [       `RGV_EG_W-1:0] m_axi_rdata,
    input  wire [ `RGV_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready
);

  `include "rgv_defines.vh"

  localparam integer NU = RGV_NUNIT;
  localparam integer OLD_W = RGV_LANES * RGV_WORD_W;  // raw old words of one EG
  localparam integer NALIGNED = 3;  // units that publish their position: ALU 0, ALU 1, multiply
  localparam integer POS_W = 6;  // published EG index, 0 to 32
  localparam integer COUNT_W = 2;  // pending-write and generation counts
  localparam integer OWN_W = RGV_ROB_DEPTH * RGV_NREG * COUNT_W;

  // DISPATCH BUS
  wire [NU-1:0] ds_valid;
  wire [NU-1:0] ex_busy;
  wire [NU-1:0] ex_idle;
  wire [RGV_OP_W-1:0] ds_op;
  wire ds_masked;
  wire [RGV_OPND_W-1:0] ds_opnd;
  wire ds_wide_vs2;
  wire [RGV_REG_W-1:0] ds_vd;
  wire [RGV_REG_W-1:0] ds_vs1;
  wire [RGV_REG_W-1:0] ds_vs2;
  wire [RGV_XLEN-1:0] ds_scalar;
  wire [RGV_XLEN-1:0] ds_rs2;
  wire [RGV_SEW_W-1:0] ds_sew;
  wire [RGV_LMUL_W-1:0] ds_lmul;
  wire [RGV_VL_W-1:0] ds_vl;
  wire [RGV_VSTART_W-1:0] ds_vstart;
  wire [RGV_VXRM_W-1:0] ds_vxrm;
  wire [RGV_ROB_W-1:0] ds_rob;
  wire [RGV_CHK_W-1:0] ds_chk;
  wire [NU-1:0] ds_prod;
  wire [RGV_MOP_W-1:0] ds_mop;
  wire [RGV_EEW_W-1:0] ds_eew;
  wire [NALIGNED-1:0] ds_war_valid;
  wire [NALIGNED*RGV_ROB_W-1:0] ds_war_rob;
  wire ds_first_hold;

  // published positions of the aligned units
  wire [NALIGNED-1:0] ex_pub_valid;
  wire [NALIGNED*RGV_ROB_W-1:0] ex_pub_rob;
  wire [NALIGNED*POS_W-1:0] ex_pub_pos;
  wire [NALIGNED-1:0] ex_pub_done_valid;
  wire [NALIGNED*RGV_ROB_W-1:0] ex_pub_done_rob;

  // staging bus
  wire st_valid;
  wire [RGV_OP_W-1:0] st_op;
  wire st_masked;
  wire [RGV_OPND_W-1:0] st_opnd;
  wire st_wide_vs2;
  wire [RGV_REG_W-1:0] st_vd;
  wire [RGV_REG_W-1:0] st_vs1;
  wire [RGV_REG_W-1:0] st_vs2;
  wire [RGV_XLEN-1:0] st_scalar;
  wire [RGV_XLEN-1:0] st_rs2;
  wire [RGV_SEW_W-1:0] st_sew;
  wire [RGV_LMUL_W-1:0] st_lmul;
  wire [RGV_VL_W-1:0] st_vl;
  wire [RGV_VSTART_W-1:0] st_vstart;
  wire [RGV_VXRM_W-1:0] st_vxrm;
  wire [RGV_CHK_W-1:0] st_chk;
  wire [RGV_MOP_W-1:0] st_mop;
  wire [RGV_EEW_W-1:0] st_eew;

  // ROB ALLOCATION
  wire alloc_valid;
  wire [RGV_TAG_W-1:0] alloc_tag;
  wire [RGV_UNIT_W-1:0] alloc_unit;
  wire alloc_done;
  wire alloc_trap;
  wire [RGV_CAUSE_W-1:0] alloc_cause;
  wire [RGV_XLEN-1:0] alloc_data;
  wire [RGV_VSTART_W-1:0] alloc_vstart;
  wire [RGV_VTYPE_W-1:0] alloc_vtype;
  wire [RGV_VL_W-1:0] alloc_vl;
  wire [RGV_ROB_W-1:0] rob_tail;
  wire [RGV_ROB_W-1:0] rob_head;
  wire rob_full;
  wire rob_empty;

  // SCOREBOARD AND GENERATION TABLE
  wire sb_ds_valid;
  wire [RGV_NEG-1:0] sb_inc;
  wire [RGV_NREG-1:0] sb_ds_regs;  // registers a dispatch writes, not needed by the counts
  wire [RGV_NEG-1:0] sb_inc_now;  // EGs this cycle's dispatch adds a pending write to
  wire [RGV_NEG*COUNT_W-1:0] sb_pend;
  wire sb_fault;
  wire [OWN_W-1:0] iss_own;
  wire iss_fault;
  wire ctrl_fault;  // cause 25: scoreboard or generation table
  wire cmt_fault_held;

  // MICRO-OP REQUESTS AND GRANTS
  wire [NU-1:0] gr_req;
  wire [NU*RGV_NRD-1:0] gr_rd_en;
  wire [NU*RGV_NRD*RGV_EGA_W-1:0] gr_rd_addr;
  wire [NU*RGV_NRD-1:0] gr_rd_chk;
  wire [NU-1:0] gr_wr_en;
  wire [NU*RGV_EGA_W-1:0] gr_wr_addr;
  wire [NU*RGV_ROB_W-1:0] gr_rob;
  wire [NU*NU-1:0] gr_prod;
  wire [NU-1:0] gr_first;
  wire [NU-1:0] gr_wr_ok;
  wire [NU-1:0] gr_gnt;

  // OPERANDS AND WRITE-BACK
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NU*RGV_NRD*RGV_EG_W-1:0] ex_opd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NU*RGV_EG_W-1:0] wb_data;
  wire [NU*RGV_EG_W-1:0] wb_bmask;
  wire [RGV_NWR-1:0] wp_valid;
  wire [RGV_NWR*RGV_EGA_W-1:0] wp_addr;
  // the writer of each port write, read only by the block checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RGV_NWR*RGV_ROB_W-1:0] wp_rob;
  /* verilator lint_on UNUSEDSIGNAL */
  wire vrf_clear_busy;

  // COMPLETION
  wire [NU-1:0] sat_valid;
  wire [NU*RGV_ROB_W-1:0] sat_rob;
  wire [NU-1:0] cpl_valid;
  wire [NU*RGV_ROB_W-1:0] cpl_rob;
  wire [NU*RGV_XLEN-1:0] cpl_data;

  // The load-store unit is the only source of a completion fault.
  wire cpl_trap;
  wire [RGV_CAUSE_W-1:0] cpl_cause;
  wire [RGV_VSTART_W-1:0] cpl_vstart;

  // COMMIT
  wire cmt_valid;
  wire cmt_vxsat;
  wire cmt_trap;
  wire [RGV_VSTART_W-1:0] cmt_trap_vstart;
  wire [RGV_VTYPE_W-1:0] cmt_trap_vtype;
  wire [RGV_VL_W-1:0] cmt_trap_vl;
  wire cmt_restore;
  wire cmt_err;
  wire iq_busy;
  wire rob_busy;

  // REPLAY AND TRAPS
  wire [NU-1:0] rp_kill;
  wire rp_squash;
  wire [NU-1:0] rp_wbkill;
  wire err_valid;
  wire [RGV_XLEN-1:0] err_tval;
  wire vrf_idle;
  wire trap_hold;
  wire flush;
  wire [NU-1:0] stop_valid;
  wire [NU*RGV_ROB_W-1:0] stop_rob;
  wire [NU*RGV_VSTART_W-1:0] stop_vstart;

  // UNDO LOG
  wire [RGV_NWR-1:0] wr_valid;
  wire [RGV_NWR*RGV_EGA_W-1:0] wr_addr;
  wire [RGV_NWR*RGV_ROB_W-1:0] wr_rob;
  wire [RGV_NWR*OLD_W-1:0] wr_old;
  wire [RGV_UL_W-1:0] ul_used;  // undo-log entries in use
  wire [RGV_NWR-1:0] ul_restore;
  wire [RGV_NWR*RGV_EGA_W-1:0] ul_restore_addr;
  wire [RGV_NWR*OLD_W-1:0] ul_restore_old;

  assign busy_o     = iq_busy | rob_busy;
  assign sb_inc_now = {RGV_NEG{sb_ds_valid}} & sb_inc;
  assign ctrl_fault = sb_fault | iss_fault;

  wire unused_sb_ds_regs = &{1'b0, sb_ds_regs};

  // ISSUE AND CONFIGURATION
  rgv_issue u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .issue_valid_i      (issue_valid_i),
      .issue_ready_o      (issue_ready_o),
      .issue_insn_i       (issue_insn_i),
      .issue_rs1_i        (issue_rs1_i),
      .issue_rs2_i        (issue_rs2_i),
      .issue_tag_i        (issue_tag_i),
      .ds_valid_o         (ds_valid),
      .ex_busy_i          (ex_busy),
      .ex_idle_i          (ex_idle),
      .ds_op_o            (ds_op),
      .ds_masked_o        (ds_masked),
      .ds_opnd_o          (ds_opnd),
      .ds_wide_vs2_o      (ds_wide_vs2),
      .ds_vd_o            (ds_vd),
      .ds_vs1_o           (ds_vs1),
      .ds_vs2_o           (ds_vs2),
      .ds_scalar_o        (ds_scalar),
      .ds_rs2_o           (ds_rs2),
      .ds_sew_o           (ds_sew),
      .ds_lmul_o          (ds_lmul),
      .ds_vl_o            (ds_vl),
      .ds_vstart_o        (ds_vstart),
      .ds_vxrm_o          (ds_vxrm),
      .ds_rob_o           (ds_rob),
      .ds_chk_o           (ds_chk),
      .ds_prod_o          (ds_prod),
      .ds_mop_o           (ds_mop),
      .ds_eew_o           (ds_eew),
      .ds_war_valid_o     (ds_war_valid),
      .ds_war_rob_o       (ds_war_rob),
      .ds_first_hold_o    (ds_first_hold),
      .ex_pub_valid_i     (ex_pub_valid),
      .ex_pub_rob_i       (ex_pub_rob),
      .ex_pub_pos_i       (ex_pub_pos),
      .ex_pub_done_valid_i(ex_pub_done_valid),
      .ex_pub_done_rob_i  (ex_pub_done_rob),
      .alloc_valid_o      (alloc_valid),
      .alloc_tag_o        (alloc_tag),
      .alloc_unit_o       (alloc_unit),
      .alloc_done_o       (alloc_done),
      .alloc_trap_o       (alloc_trap),
      .alloc_cause_o      (alloc_cause),
      .alloc_data_o       (alloc_data),
      .alloc_vstart_o     (alloc_vstart),
      .alloc_vtype_o      (alloc_vtype),
      .alloc_vl_o         (alloc_vl),
      .rob_tail_i         (rob_tail),
      .rob_full_i         (rob_full),
      .rob_empty_i        (rob_empty),
      .sb_ds_valid_o      (sb_ds_valid),
      .sb_ds_regs_o       (sb_ds_regs),
      .sb_ds_clr_o        (sb_inc),
      .iss_own_o          (iss_own),
      .iss_fault_o        (iss_fault),
      .st_valid_o         (st_valid),
      .st_op_o            (st_op),
      .st_masked_o        (st_masked),
      .st_opnd_o          (st_opnd),
      .st_wide_vs2_o      (st_wide_vs2),
      .st_vd_o            (st_vd),
      .st_vs1_o           (st_vs1),
      .st_vs2_o           (st_vs2),
      .st_scalar_o        (st_scalar),
      .st_rs2_o           (st_rs2),
      .st_sew_o           (st_sew),
      .st_lmul_o          (st_lmul),
      .st_vl_o            (st_vl),
      .st_vstart_o        (st_vstart),
      .st_vxrm_o          (st_vxrm),
      .st_chk_o           (st_chk),
      .st_mop_o           (st_mop),
      .st_eew_o           (st_eew),
      .cpl_valid_i        (cpl_valid),
      .cpl_rob_i          (cpl_rob),
      .cmt_valid_i        (cmt_valid),
      .cmt_vxsat_i        (cmt_vxsat),
      .cmt_trap_i         (cmt_trap),
      .cmt_trap_vstart_i  (cmt_trap_vstart),
      .cmt_trap_vtype_i   (cmt_trap_vtype),
      .cmt_trap_vl_i      (cmt_trap_vl),
      .cmt_restore_i      (cmt_restore),
      .cmt_err_i          (cmt_err),
      .cmt_fault_held_i   (cmt_fault_held),
      .trap_hold_i        (trap_hold),
      .flush_i            (flush),
      .vrf_clear_busy_i   (vrf_clear_busy),
      .iq_busy_o          (iq_busy)
  );

  // REGISTER FILE, READ STAGE AND ARBITER
  rgv_vrf u_vrf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (gr_req),
      .req_rd_en_i      (gr_rd_en),
      .req_rd_addr_i    (gr_rd_addr),
      .req_rd_chk_i     (gr_rd_chk),
      .req_wr_en_i      (gr_wr_en),
      .req_wr_addr_i    (gr_wr_addr),
      .req_rob_i        (gr_rob),
      .req_first_i      (gr_first),
      .req_wr_ok_i      (gr_wr_ok),
      .req_prod_i       (gr_prod),
      .ds_valid_i       (ds_valid),
      .ds_prod_i        (ds_prod),
      .gnt_o            (gr_gnt),
      .rob_head_i       (rob_head),
      .sb_pend_i        (sb_pend),
      .sb_inc_i         (sb_inc_now),
      .iss_own_i        (iss_own),
      .opd_o            (ex_opd),
      .wb_data_i        (wb_data),
      .wb_bmask_i       (wb_bmask),
      .wp_valid_o       (wp_valid),
      .wp_addr_o        (wp_addr),
      .wp_rob_o         (wp_rob),
      .clear_busy_o     (vrf_clear_busy),
      .rp_kill_o        (rp_kill),
      .rp_squash_o      (rp_squash),
      .rp_wbkill_o      (rp_wbkill),
      .err_valid_o      (err_valid),
      .err_tval_o       (err_tval),
      .vrf_idle_o       (vrf_idle),
      .trap_hold_i      (trap_hold),
      .flush_i          (flush),
      .sb_fault_i       (sb_fault),
      .iss_fault_i      (iss_fault),
      .wr_valid_o       (wr_valid),
      .wr_addr_o        (wr_addr),
      .wr_rob_o         (wr_rob),
      .wr_old_o         (wr_old),
      .ul_used_i        (ul_used),
      .ul_restore_i     (ul_restore),
      .ul_restore_addr_i(ul_restore_addr),
      .ul_restore_old_i (ul_restore_old)
  );

  // SCOREBOARD
  rgv_sb #(
      .NREG(RGV_NREG),
      .EGS (RGV_EGS)
  ) u_sb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush),
      .ds_valid_i(sb_ds_valid),
      .ds_inc_i  (sb_inc),
      .wb_valid_i(wp_valid),
      .wb_addr_i (wp_addr),
      .pend_o    (sb_pend),
      .fault_o   (sb_fault)
  );

  // reduction and load-store take no grant in the dispatch cycle
  assign gr_first[RGV_UNIT_RDP] = 1'b0;
  assign gr_first[RGV_UNIT_LSU] = 1'b0;

  // The reduction, permute and load-store units take the instruction at dispatch.
  wire unused_staging = &{1'b0, st_rs2, st_mop, st_eew};

  // ALU 0 AND ALU 1
  genvar alu_index;
  generate
    for (alu_index = 0; alu_index < 2; alu_index = alu_index + 1) begin : g_alu
      rgv_alu #(
          .UNIT(alu_index)
      ) u_alu (
          .clk_i              (clk_i),
          .rst_ni             (rst_ni),
          .ds_valid_i         (ds_valid[alu_index]),
          .ex_busy_o          (ex_busy[alu_index]),
          .ex_idle_o          (ex_idle[alu_index]),
          .ds_op_i            (ds_op),
          .ds_masked_i        (ds_masked),
          .ds_opnd_i          (ds_opnd),
          .ds_wide_vs2_i      (ds_wide_vs2),
          .ds_vd_i            (ds_vd),
          .ds_vs1_i           (ds_vs1),
          .ds_vs2_i           (ds_vs2),
          .ds_scalar_i        (ds_scalar),
          .ds_sew_i           (ds_sew),
          .ds_lmul_i          (ds_lmul),
          .ds_vl_i            (ds_vl),
          .ds_vstart_i        (ds_vstart),
          .ds_vxrm_i          (ds_vxrm),
          .ds_rob_i           (ds_rob),
          .ds_chk_i           (ds_chk),
          .ds_prod_i          (ds_prod),
          .ds_war_valid_i     (ds_war_valid),
          .ds_war_rob_i       (ds_war_rob),
          .ds_first_hold_i    (ds_first_hold),
          .st_valid_i         (st_valid),
          .st_op_i            (st_op),
          .st_masked_i        (st_masked),
          .st_opnd_i          (st_opnd),
          .st_wide_vs2_i      (st_wide_vs2),
          .st_vd_i            (st_vd),
          .st_vs1_i           (st_vs1),
          .st_vs2_i           (st_vs2),
          .st_scalar_i        (st_scalar),
          .st_sew_i           (st_sew),
          .st_lmul_i          (st_lmul),
          .st_vl_i            (st_vl),
          .st_vstart_i        (st_vstart),
          .st_vxrm_i          (st_vxrm),
          .st_chk_i           (st_chk),
          .gr_req_o           (gr_req[alu_index]),
          .gr_first_o         (gr_first[alu_index]),
          .gr_rd_en_o         (gr_rd_en[alu_index*RGV_NRD+:RGV_NRD]),
          .gr_rd_addr_o       (gr_rd_addr[alu_index*RGV_NRD*RGV_EGA_W+:RGV_NRD*RGV_EGA_W]),
          .gr_rd_chk_o        (gr_rd_chk[alu_index*RGV_NRD+:RGV_NRD]),
          .gr_wr_en_o         (gr_wr_en[alu_index]),
          .gr_wr_addr_o       (gr_wr_addr[alu_index*RGV_EGA_W+:RGV_EGA_W]),
          .gr_rob_o           (gr_rob[alu_index*RGV_ROB_W+:RGV_ROB_W]),
          .gr_prod_o          (gr_prod[alu_index*NU+:NU]),
          .gr_wr_ok_o         (gr_wr_ok[alu_index]),
          .gr_gnt_i           (gr_gnt[alu_index]),
          .ex_opd_i           (ex_opd[alu_index*RGV_NRD*RGV_EG_W+:RGV_NRD*RGV_EG_W]),
          .wb_data_o          (wb_data[alu_index*RGV_EG_W+:RGV_EG_W]),
          .wb_bmask_o         (wb_bmask[alu_index*RGV_EG_W+:RGV_EG_W]),
          .sat_valid_o        (sat_valid[alu_index]),
          .sat_rob_o          (sat_rob[alu_index*RGV_ROB_W+:RGV_ROB_W]),
          .cpl_valid_o        (cpl_valid[alu_index]),
          .cpl_rob_o          (cpl_rob[alu_index*RGV_ROB_W+:RGV_ROB_W]),
          .cpl_valid_i        (cpl_valid),
          .cpl_rob_i          (cpl_rob),
          .ex_pub_valid_o     (ex_pub_valid[alu_index]),
          .ex_pub_rob_o       (ex_pub_rob[alu_index*RGV_ROB_W+:RGV_ROB_W]),
          .ex_pub_pos_o       (ex_pub_pos[alu_index*POS_W+:POS_W]),
          .ex_pub_done_valid_o(ex_pub_done_valid[alu_index]),
          .ex_pub_done_rob_o  (ex_pub_done_rob[alu_index*RGV_ROB_W+:RGV_ROB_W]),
          .ex_pub_valid_i     (ex_pub_valid),
          .ex_pub_rob_i       (ex_pub_rob),
          .ex_pub_pos_i       (ex_pub_pos),
          .ex_pub_done_valid_i(ex_pub_done_valid),
          .ex_pub_done_rob_i  (ex_pub_done_rob),
          .rp_kill_i          (rp_kill[alu_index]),
          .rp_squash_i        (rp_squash),
          .rp_wbkill_i        (rp_wbkill[alu_index]),
          .flush_i            (flush),
          .stop_valid_o       (stop_valid[alu_index]),
          .stop_rob_o         (stop_rob[alu_index*RGV_ROB_W+:RGV_ROB_W]),
          .stop_vstart_o      (stop_vstart[alu_index*RGV_VSTART_W+:RGV_VSTART_W])
      );
      assign cpl_data[alu_index*RGV_XLEN+:RGV_XLEN] = {RGV_XLEN{1'b0}};
    end
  endgenerate

  // MULTIPLY
  rgv_mul u_mul (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ds_valid_i         (ds_valid[RGV_UNIT_MUL]),
      .ex_busy_o          (ex_busy[RGV_UNIT_MUL]),
      .ex_idle_o          (ex_idle[RGV_UNIT_MUL]),
      .ds_op_i            (ds_op),
      .ds_masked_i        (ds_masked),
      .ds_opnd_i          (ds_opnd),
      .ds_wide_vs2_i      (ds_wide_vs2),
      .ds_vd_i            (ds_vd),
      .ds_vs1_i           (ds_vs1),
      .ds_vs2_i           (ds_vs2),
      .ds_scalar_i        (ds_scalar),
      .ds_sew_i           (ds_sew),
      .ds_lmul_i          (ds_lmul),
      .ds_vl_i            (ds_vl),
      .ds_vstart_i        (ds_vstart),
      .ds_vxrm_i          (ds_vxrm),
      .ds_rob_i           (ds_rob),
      .ds_chk_i           (ds_chk),
      .ds_prod_i          (ds_prod),
      .ds_war_valid_i     (ds_war_valid),
      .ds_war_rob_i       (ds_war_rob),
      .ds_first_hold_i    (ds_first_hold),
      .st_valid_i         (st_valid),
      .st_op_i            (st_op),
      .st_masked_i        (st_masked),
      .st_opnd_i          (st_opnd),
      .st_wide_vs2_i      (st_wide_vs2),
      .st_vd_i            (st_vd),
      .st_vs1_i           (st_vs1),
      .st_vs2_i           (st_vs2),
      .st_scalar_i        (st_scalar),
      .st_sew_i           (st_sew),
      .st_lmul_i          (st_lmul),
      .st_vl_i            (st_vl),
      .st_vstart_i        (st_vstart),
      .st_vxrm_i          (st_vxrm),
      .st_chk_i           (st_chk),
      .gr_req_o           (gr_req[RGV_UNIT_MUL]),
      .gr_first_o         (gr_first[RGV_UNIT_MUL]),
      .gr_rd_en_o         (gr_rd_en[RGV_UNIT_MUL*RGV_NRD+:RGV_NRD]),
      .gr_rd_addr_o       (gr_rd_addr[RGV_UNIT_MUL*RGV_NRD*RGV_EGA_W+:RGV_NRD*RGV_EGA_W]),
      .gr_rd_chk_o        (gr_rd_chk[RGV_UNIT_MUL*RGV_NRD+:RGV_NRD]),
      .gr_wr_en_o         (gr_wr_en[RGV_UNIT_MUL]),
      .gr_wr_addr_o       (gr_wr_addr[RGV_UNIT_MUL*RGV_EGA_W+:RGV_EGA_W]),
      .gr_rob_o           (gr_rob[RGV_UNIT_MUL*RGV_ROB_W+:RGV_ROB_W]),
      .gr_prod_o          (gr_prod[RGV_UNIT_MUL*NU+:NU]),
      .gr_wr_ok_o         (gr_wr_ok[RGV_UNIT_MUL]),
      .gr_gnt_i           (gr_gnt[RGV_UNIT_MUL]),
      .ex_opd_i           (ex_opd[RGV_UNIT_MUL*RGV_NRD*RGV_EG_W+:RGV_NRD*RGV_EG_W]),
      .wb_data_o          (wb_data[RGV_UNIT_MUL*RGV_EG_W+:RGV_EG_W]),
      .wb_bmask_o         (wb_bmask[RGV_UNIT_MUL*RGV_EG_W+:RGV_EG_W]),
      .sat_valid_o        (sat_valid[RGV_UNIT_MUL]),
      .sat_rob_o          (sat_rob[RGV_UNIT_MUL*RGV_ROB_W+:RGV_ROB_W]),
      .cpl_valid_o        (cpl_valid[RGV_UNIT_MUL]),
      .cpl_rob_o          (cpl_rob[RGV_UNIT_MUL*RGV_ROB_W+:RGV_ROB_W]),
      .cpl_valid_i        (cpl_valid),
      .cpl_rob_i          (cpl_rob),
      .ex_pub_valid_o     (ex_pub_valid[RGV_UNIT_MUL]),
      .ex_pub_rob_o       (ex_pub_rob[RGV_UNIT_MUL*RGV_ROB_W+:RGV_ROB_W]),
      .ex_pub_pos_o       (ex_pub_pos[RGV_UNIT_MUL*POS_W+:POS_W]),
      .ex_pub_done_valid_o(ex_pub_done_valid[RGV_UNIT_MUL]),
      .ex_pub_done_rob_o  (ex_pub_done_rob[RGV_UNIT_MUL*RGV_ROB_W+:RGV_ROB_W]),
      .ex_pub_valid_i     (ex_pub_valid),
      .ex_pub_rob_i       (ex_pub_rob),
      .ex_pub_pos_i       (ex_pub_pos),
      .ex_pub_done_valid_i(ex_pub_done_valid),
      .ex_pub_done_rob_i  (ex_pub_done_rob),
      .rp_kill_i          (rp_kill[RGV_UNIT_MUL]),
      .rp_squash_i        (rp_squash),
      .rp_wbkill_i        (rp_wbkill[RGV_UNIT_MUL]),
      .flush_i            (flush),
      .stop_valid_o       (stop_valid[RGV_UNIT_MUL]),
      .stop_rob_o         (stop_rob[RGV_UNIT_MUL*RGV_ROB_W+:RGV_ROB_W]),
      .stop_vstart_o      (stop_vstart[RGV_UNIT_MUL*RGV_VSTART_W+:RGV_VSTART_W])
  );
  assign cpl_data[RGV_UNIT_MUL*RGV_XLEN+:RGV_XLEN] = {RGV_XLEN{1'b0}};

  // REDUCTION AND PERMUTE
  rgv_rdp u_rdp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ds_valid_i   (ds_valid[RGV_UNIT_RDP]),
      .ex_busy_o    (ex_busy[RGV_UNIT_RDP]),
      .ex_idle_o    (ex_idle[RGV_UNIT_RDP]),
      .ds_op_i      (ds_op),
      .ds_masked_i  (ds_masked),
      .ds_opnd_i    (ds_opnd),
      .ds_wide_vs2_i(ds_wide_vs2),
      .ds_vd_i      (ds_vd),
      .ds_vs1_i     (ds_vs1),
      .ds_vs2_i     (ds_vs2),
      .ds_scalar_i  (ds_scalar),
      .ds_sew_i     (ds_sew),
      .ds_lmul_i    (ds_lmul),
      .ds_vl_i      (ds_vl),
      .ds_vstart_i  (ds_vstart),
      .ds_vxrm_i    (ds_vxrm),
      .ds_rob_i     (ds_rob),
      .ds_chk_i     (ds_chk),
      .ds_prod_i    (ds_prod),
      .gr_req_o     (gr_req[RGV_UNIT_RDP]),
      .gr_rd_en_o   (gr_rd_en[RGV_UNIT_RDP*RGV_NRD+:RGV_NRD]),
      .gr_rd_addr_o (gr_rd_addr[RGV_UNIT_RDP*RGV_NRD*RGV_EGA_W+:RGV_NRD*RGV_EGA_W]),
      .gr_rd_chk_o  (gr_rd_chk[RGV_UNIT_RDP*RGV_NRD+:RGV_NRD]),
      .gr_wr_en_o   (gr_wr_en[RGV_UNIT_RDP]),
      .gr_wr_addr_o (gr_wr_addr[RGV_UNIT_RDP*RGV_EGA_W+:RGV_EGA_W]),
      .gr_rob_o     (gr_rob[RGV_UNIT_RDP*RGV_ROB_W+:RGV_ROB_W]),
      .gr_prod_o    (gr_prod[RGV_UNIT_RDP*NU+:NU]),
      .gr_wr_ok_o   (gr_wr_ok[RGV_UNIT_RDP]),
      .gr_gnt_i     (gr_gnt[RGV_UNIT_RDP]),
      .ex_opd_i     (ex_opd[RGV_UNIT_RDP*RGV_NRD*RGV_EG_W+:RGV_NRD*RGV_EG_W]),
      .wb_data_o    (wb_data[RGV_UNIT_RDP*RGV_EG_W+:RGV_EG_W]),
      .wb_bmask_o   (wb_bmask[RGV_UNIT_RDP*RGV_EG_W+:RGV_EG_W]),
      .sat_valid_o  (sat_valid[RGV_UNIT_RDP]),
      .sat_rob_o    (sat_rob[RGV_UNIT_RDP*RGV_ROB_W+:RGV_ROB_W]),
      .cpl_valid_o  (cpl_valid[RGV_UNIT_RDP]),
      .cpl_rob_o    (cpl_rob[RGV_UNIT_RDP*RGV_ROB_W+:RGV_ROB_W]),
      .cpl_data_o   (cpl_data[RGV_UNIT_RDP*RGV_XLEN+:RGV_XLEN]),
      .rp_kill_i    (rp_kill[RGV_UNIT_RDP]),
      .rp_squash_i  (rp_squash),
      .rp_wbkill_i  (rp_wbkill[RGV_UNIT_RDP]),
      .flush_i      (flush),
      .stop_valid_o (stop_valid[RGV_UNIT_RDP]),
      .stop_rob_o   (stop_rob[RGV_UNIT_RDP*RGV_ROB_W+:RGV_ROB_W]),
      .stop_vstart_o(stop_vstart[RGV_UNIT_RDP*RGV_VSTART_W+:RGV_VSTART_W])
  );

  // LOAD-STORE
  rgv_lsu u_lsu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ds_valid_i   (ds_valid[RGV_UNIT_LSU]),
      .ex_busy_o    (ex_busy[RGV_UNIT_LSU]),
      .ex_idle_o    (ex_idle[RGV_UNIT_LSU]),
      .ds_op_i      (ds_op),
      .ds_masked_i  (ds_masked),
      .ds_vd_i      (ds_vd),
      .ds_vs2_i     (ds_vs2),
      .ds_scalar_i  (ds_scalar),
      .ds_rs2_i     (ds_rs2),
      .ds_sew_i     (ds_sew),
      .ds_lmul_i    (ds_lmul),
      .ds_vl_i      (ds_vl),
      .ds_vstart_i  (ds_vstart),
      .ds_rob_i     (ds_rob),
      .ds_chk_i     (ds_chk),
      .ds_prod_i    (ds_prod),
      .ds_mop_i     (ds_mop),
      .ds_eew_i     (ds_eew),
      .gr_req_o     (gr_req[RGV_UNIT_LSU]),
      .gr_rd_en_o   (gr_rd_en[RGV_UNIT_LSU*RGV_NRD+:RGV_NRD]),
      .gr_rd_addr_o (gr_rd_addr[RGV_UNIT_LSU*RGV_NRD*RGV_EGA_W+:RGV_NRD*RGV_EGA_W]),
      .gr_rd_chk_o  (gr_rd_chk[RGV_UNIT_LSU*RGV_NRD+:RGV_NRD]),
      .gr_wr_en_o   (gr_wr_en[RGV_UNIT_LSU]),
      .gr_wr_addr_o (gr_wr_addr[RGV_UNIT_LSU*RGV_EGA_W+:RGV_EGA_W]),
      .gr_rob_o     (gr_rob[RGV_UNIT_LSU*RGV_ROB_W+:RGV_ROB_W]),
      .gr_prod_o    (gr_prod[RGV_UNIT_LSU*NU+:NU]),
      .gr_wr_ok_o   (gr_wr_ok[RGV_UNIT_LSU]),
      .gr_gnt_i     (gr_gnt[RGV_UNIT_LSU]),
      .ex_opd_i     (ex_opd[RGV_UNIT_LSU*RGV_NRD*RGV_EG_W+:RGV_NRD*RGV_EG_W]),
      .wb_data_o    (wb_data[RGV_UNIT_LSU*RGV_EG_W+:RGV_EG_W]),
      .wb_bmask_o   (wb_bmask[RGV_UNIT_LSU*RGV_EG_W+:RGV_EG_W]),
      .cpl_valid_o  (cpl_valid[RGV_UNIT_LSU]),
      .cpl_rob_o    (cpl_rob[RGV_UNIT_LSU*RGV_ROB_W+:RGV_ROB_W]),
      .cpl_data_o   (cpl_data[RGV_UNIT_LSU*RGV_XLEN+:RGV_XLEN]),
      .cpl_trap_o   (cpl_trap),
      .cpl_cause_o  (cpl_cause),
      .cpl_vstart_o (cpl_vstart),
      .rob_head_i   (rob_head),
      .rp_kill_i    (rp_kill[RGV_UNIT_LSU]),
      .rp_squash_i  (rp_squash),
      .rp_wbkill_i  (rp_wbkill[RGV_UNIT_LSU]),
      .flush_i      (flush),
      .stop_valid_o (stop_valid[RGV_UNIT_LSU]),
      .stop_rob_o   (stop_rob[RGV_UNIT_LSU*RGV_ROB_W+:RGV_ROB_W]),
      .stop_vstart_o(stop_vstart[RGV_UNIT_LSU*RGV_VSTART_W+:RGV_VSTART_W]),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );
  assign sat_valid[RGV_UNIT_LSU] = 1'b0;
  assign sat_rob[RGV_UNIT_LSU*RGV_ROB_W+:RGV_ROB_W] = {RGV_ROB_W{1'b0}};

  // COMMIT
  rgv_cmt u_cmt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_tag_i      (alloc_tag),
      .alloc_unit_i     (alloc_unit),
      .alloc_done_i     (alloc_done),
      .alloc_trap_i     (alloc_trap),
      .alloc_cause_i    (alloc_cause),
      .alloc_data_i     (alloc_data),
      .alloc_vstart_i   (alloc_vstart),
      .alloc_vtype_i    (alloc_vtype),
      .alloc_vl_i       (alloc_vl),
      .rob_tail_o       (rob_tail),
      .rob_head_o       (rob_head),
      .rob_full_o       (rob_full),
      .rob_empty_o      (rob_empty),
      .cpl_valid_i      (cpl_valid),
      .cpl_rob_i        (cpl_rob),
      .cpl_data_i       (cpl_data),
      .cpl_trap_i       (cpl_trap),
      .cpl_cause_i      (cpl_cause),
      .cpl_vstart_i     (cpl_vstart),
      .sat_valid_i      (sat_valid),
      .sat_rob_i        (sat_rob),
      .resp_valid_o     (resp_valid_o),
      .resp_ready_i     (resp_ready_i),
      .resp_tag_o       (resp_tag_o),
      .resp_trap_o      (resp_trap_o),
      .resp_data_o      (resp_data_o),
      .resp_cause_o     (resp_cause_o),
      .resp_vstart_o    (resp_vstart_o),
      .cmt_valid_o      (cmt_valid),
      .cmt_vxsat_o      (cmt_vxsat),
      .cmt_trap_o       (cmt_trap),
      .cmt_trap_vstart_o(cmt_trap_vstart),
      .cmt_trap_vtype_o (cmt_trap_vtype),
      .cmt_trap_vl_o    (cmt_trap_vl),
      .cmt_restore_o    (cmt_restore),
      .cmt_err_o        (cmt_err),
      .err_valid_i      (err_valid),
      .err_tval_i       (err_tval),
      .sb_fault_i       (ctrl_fault),
      .vrf_idle_i       (vrf_idle),
      .stop_valid_i     (stop_valid),
      .stop_rob_i       (stop_rob),
      .stop_vstart_i    (stop_vstart),
      .trap_hold_o      (trap_hold),
      .flush_o          (flush),
      .wr_valid_i       (wr_valid),
      .wr_addr_i        (wr_addr),
      .wr_rob_i         (wr_rob),
      .wr_old_i         (wr_old),
      .ul_used_o        (ul_used),
      .ul_restore_o     (ul_restore),
      .ul_restore_addr_o(ul_restore_addr),
      .ul_restore_old_o (ul_restore_old),
      .fault_held_o     (cmt_fault_held),
      .busy_o           (rob_busy)
  );

endmodule
