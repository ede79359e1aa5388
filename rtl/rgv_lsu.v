// Load-store unit: dispatch, micro-op sequencer, fault resolution and completion around the AXI4 manager.
`include "rgv_widths.vh"

module rgv_lsu (
    input  wire                        clk_i,
    input  wire                        rst_ni,
    // dispatch
    input  wire                        ds_valid_i,
    output wire                        ex_busy_o,
    output wire                        ex_idle_o,
    input  wire [       `RGV_OP_W-1:0] ds_op_i,
    input  wire                        ds_masked_i,
    input  wire [      `RGV_REG_W-1:0] ds_vd_i,
    input  wire [      `RGV_REG_W-1:0] ds_vs2_i,
    input  wire [       `RGV_XLEN-1:0] ds_scalar_i,
    input  wire [       `RGV_XLEN-1:0] ds_rs2_i,
    input  wire [      `RGV_SEW_W-1:0] ds_sew_i,
    input  wire [     `RGV_LMUL_W-1:0] ds_lmul_i,
    input  wire [       `RGV_VL_W-1:0] ds_vl_i,
    input  wire [   `RGV_VSTART_W-1:0] ds_vstart_i,
    input  wire [      `RGV_ROB_W-1:0] ds_rob_i,
    input  wire [      `RGV_CHK_W-1:0] ds_chk_i,
    input  wire [      `RGV_NUNIT-1:0] ds_prod_i,
    input  wire [      `RGV_MOP_W-1:0] ds_mop_i,
    input  wire [      `RGV_EEW_W-1:0] ds_eew_i,
    // micro-op request and grant
    output wire                        gr_req_o,
    output wire [        `RGV_NRD-1:0] gr_rd_en_o,
    output wire [ `RGV_RD_ADDRS_W-1:0] gr_rd_addr_o,
    output wire [        `RGV_NRD-1:0] gr_rd_chk_o,
    output wire                        gr_wr_en_o,
    output wire [      `RGV_EGA_W-1:0] gr_wr_addr_o,
    output wire [      `RGV_ROB_W-1:0] gr_rob_o,
    output wire [      `RGV_NUNIT-1:0] gr_prod_o,
    output wire                        gr_wr_ok_o,
    input  wire                        gr_gnt_i,
    // operands and write-back
    input  wire [    `RGV_OPNDS_W-1:0] ex_opd_i,
    output wire [       `RGV_EG_W-1:0] wb_data_o,
    output wire [       `RGV_EG_W-1:0] wb_bmask_o,
    // completion
    output wire                        cpl_valid_o,
    output wire [      `RGV_ROB_W-1:0] cpl_rob_o,
    output wire [       `RGV_XLEN-1:0] cpl_data_o,
    output wire                        cpl_trap_o,
    output wire [    `RGV_CAUSE_W-1:0] cpl_cause_o,
    output wire [   `RGV_VSTART_W-1:0] cpl_vstart_o,
    // ordering, replay and trap
    input  wire [      `RGV_ROB_W-1:0] rob_head_i,
    input  wire                        rp_kill_i,
    input  wire                        rp_squash_i,
    input  wire                        rp_wbkill_i,
    input  wire                        flush_i,
    output wire                        stop_valid_o,
    output wire [      `RGV_ROB_W-1:0] stop_rob_o,
    output wire [   `RGV_VSTART_W-1:0] stop_vstart_o,
    // AXI4 manager
    output wire [   `RGV_AXI_ID_W-1:0] m_axi_awid,
    output wire [ `RGV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [  `RGV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `RGV_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RGV_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [ `RGV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [ `RGV_AXI_STRB_W-1:0] m_axi_wstrb,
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
    input  wire [ `RGV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `RGV_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready
);

  `include "rgv_defines.vh"

  localparam integer JW_W = 12;  // signed register byte offset
  localparam integer EL_W = 10;  // element index, 0 to 512
  localparam integer PEG_W = 8;  // signed element group position
  localparam integer PTR_W = 6;  // element group pointer, 0 to 32
  localparam integer MASK_W = 512;
  localparam integer MK_W = 3;  // mask element groups, 0 to 4
  localparam integer SKIP_W = 32;  // beats after a failed one

  // vl never exceeds VLMAX, so the group size is not needed.
  wire unused_inputs = &{1'b0, ds_lmul_i};

  // INSTRUCTION
  wire start;
  wire [PTR_W-1:0] start_eg;
  wire [MK_W-1:0] start_mask;
  wire [PTR_W-1:0] start_index;
  wire store;
  wire [RGV_MOP_W-1:0] mop;
  wire masked;
  wire indexed;
  wire [RGV_REG_W-1:0] vd;
  wire [RGV_REG_W-1:0] vs2;
  wire [RGV_XLEN-1:0] base;
  wire [RGV_EEW_W-1:0] deew;
  wire [RGV_ROB_W-1:0] rob;
  wire [RGV_CHK_W-1:0] chk;
  wire [RGV_NUNIT-1:0] prod;
  wire [JW_W-1:0] jstart;
  wire [JW_W-1:0] jlim;
  wire [PTR_W-1:0] wend;
  wire [PTR_W-1:0] dend;
  wire [MK_W-1:0] mask_end;
  wire [PTR_W-1:0] index_end;

  // CONTROL
  wire [RGV_MOP_W-1:0] ag_mop;
  wire ag_masked;
  wire [RGV_XLEN-1:0] ag_base;
  wire [RGV_XLEN-1:0] ag_stride;
  wire [RGV_EEW_W-1:0] ag_eew;
  wire [RGV_EEW_W-1:0] ag_ieew;
  wire [RGV_VL_W-1:0] ag_vl;
  wire [RGV_VSTART_W-1:0] ag_vstart;
  wire ag_young;
  wire launch;
  wire [RGV_XLEN-1:0] launch_beat;
  wire [JW_W-1:0] launch_jw;
  wire bank;
  wire take_bank;
  wire [PTR_W-1:0] young_floor;
  wire young_drop;
  wire ld_stale;
  wire young_err;
  wire promote_early;
  wire last_grant;
  wire old_held;
  wire old_done;
  wire [PTR_W-1:0] old_free;
  wire old_cpl;
  wire load_old;
  wire ag_start;
  wire ag_stop;
  wire ag_run;
  wire ag_take;
  wire ag_retry;
  wire [RGV_XLEN-1:0] retry_addr;
  wire [JW_W-1:0] retry_jw;
  wire [SKIP_W-1:0] skip_beats;
  wire [PTR_W-1:0] data_avail;
  wire ld_keep;
  wire ld_drain;
  wire st_cancel;
  wire fault_keep;
  wire working;
  wire fetching;
  wire data_block;
  wire [PEG_W-1:0] done_eg;
  wire [PTR_W-1:0] data_floor;
  wire rewind;
  wire [PTR_W-1:0] rewind_eg;
  wire st_err_now;
  wire st_err_seen;

  // SEQUENCER OUTPUTS
  wire [MASK_W-1:0] mask_q;
  wire [MASK_W-1:0] index_q;
  wire [2:0] mk_done_q;
  wire [PTR_W-1:0] ix_done_q;
  wire [PTR_W-1:0] st_done_q;
  wire [PTR_W-1:0] w_free_q;
  wire w_lost;
  wire seq_quiet;
  wire data_quiet;
  wire seq_pipe_busy;

  // ADDRESS GENERATOR
  wire ag_valid;
  wire [31:0] ag_addr;
  wire [2:0] ag_size;
  wire [JW_W-1:0] ag_jw;
  wire [15:0] ag_lanes;
  wire [EL_W-1:0] ag_elem;
  wire ag_single;
  wire ag_mis;
  wire [PEG_W-1:0] ag_pos_eg;
  wire [PTR_W-1:0] ag_pos_index;
  wire ag_done;
  wire ag_retrying;
  wire ag_sending;
  wire ld_free;
  wire st_free;
  wire st_owed;

  rgv_lsu_agen u_agen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mop_i        (ag_mop),
      .masked_i     (ag_masked),
      .eew_i        (ag_eew),
      .ieew_i       (ag_ieew),
      .base_i       (ag_base),
      .stride_i     (ag_stride),
      .vstart_i     (ag_vstart),
      .vl_i         (ag_vl),
      .start_i      (ag_start),
      .launch_i     (launch),
      .launch_beat_i(launch_beat),
      .launch_jw_i  (launch_jw),
      .stop_i       (ag_stop),
      .run_i        (ag_run),
      .take_i       (ag_take),
      .retry_i      (ag_retry),
      .retry_addr_i (retry_addr),
      .retry_jw_i   (retry_jw),
      .skip_i       (skip_beats),
      .mask_i       (mask_q),
      .mask_avail_i (ag_young ? 3'd0 : mk_done_q),
      .index_i      (index_q),
      .index_avail_i(ix_done_q),
      .data_avail_i (data_avail),
      .cand_valid_o (ag_valid),
      .cand_addr_o  (ag_addr),
      .cand_size_o  (ag_size),
      .cand_jw_o    (ag_jw),
      .cand_lanes_o (ag_lanes),
      .cand_elem_o  (ag_elem),
      .cand_single_o(ag_single),
      .mis_o        (ag_mis),
      .pos_eg_o     (ag_pos_eg),
      .pos_index_o  (ag_pos_index),
      .retrying_o   (ag_retrying),
      .sending_o    (ag_sending),
      .done_o       (ag_done)
  );

  wire                    handoff;
  wire [             2:0] ld_slot;
  wire                    st_fill;
  wire [             2:0] st_fill_slot;
  wire [           127:0] ld_data;
  wire                    ld_empty;
  wire [       PEG_W-1:0] ld_oldest_eg;
  wire                    ld_oldest_valid;
  wire [            31:0] ld_rsp_addr;
  wire [        EL_W-1:0] ld_rsp_elem;
  wire                    ld_rsp_err;
  wire [        JW_W-1:0] ld_rsp_jw;
  wire                    ld_rsp_kept;
  wire                    ld_rsp_single;
  wire                    ld_rsp_valid;
  wire [             3:0] st_count;
  wire                    st_empty;
  wire [        EL_W-1:0] st_head_elem;
  wire                    st_head_valid;
  wire                    st_idle;
  wire                    st_pop;
  wire [            31:0] st_rsp_addr;
  wire [        EL_W-1:0] st_rsp_elem;
  wire                    st_rsp_err;
  wire [        JW_W-1:0] st_rsp_jw;
  wire                    st_rsp_single;
  wire                    st_rsp_valid;
  wire                    tail_busy;
  wire                    tail_cpl_valid;
  wire [   RGV_ROB_W-1:0] tail_cpl_rob;
  wire [    RGV_XLEN-1:0] tail_cpl_data;
  wire                    tail_cpl_trap;
  wire [ RGV_CAUSE_W-1:0] tail_cpl_cause;
  wire [RGV_VSTART_W-1:0] tail_cpl_vstart;

  // AXI4 MANAGER
  rgv_lsu_axi u_axi (
      .ag_addr(ag_addr),
      .ag_elem(ag_elem),
      .ag_jw(ag_jw),
      .ag_lanes(ag_lanes),
      .ag_retrying(ag_retrying),
      .ag_single(ag_single),
      .ag_size(ag_size),
      .ag_take(ag_take),
      .ag_young(ag_young),
      .bank(bank),
      .base(base),
      .clk_i(clk_i),
      .deew(deew),
      .st_data(ex_opd_i[RGV_SLOT_VD*RGV_EG_W+:RGV_EG_W]),
      .fault_keep(fault_keep),
      .flush_i(flush_i),
      .handoff(handoff),
      .ld_drain(ld_drain),
      .ld_keep(ld_keep),
      .ld_slot(ld_slot),
      .load_old(load_old),
      .m_axi_arready(m_axi_arready),
      .m_axi_awready(m_axi_awready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rid(m_axi_rid),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_wready(m_axi_wready),
      .mop(mop),
      .rob(rob),
      .rst_ni(rst_ni),
      .st_cancel(st_cancel),
      .st_fill(st_fill),
      .st_fill_slot(st_fill_slot),
      .store(store),
      .take_bank(take_bank),
      .w_free_q(w_free_q),
      .young_drop(young_drop),
      .young_floor(young_floor),
      .ld_data(ld_data),
      .ld_empty(ld_empty),
      .ld_free(ld_free),
      .ld_oldest_eg(ld_oldest_eg),
      .ld_oldest_valid(ld_oldest_valid),
      .ld_rsp_addr(ld_rsp_addr),
      .ld_rsp_elem(ld_rsp_elem),
      .ld_rsp_err(ld_rsp_err),
      .ld_rsp_jw(ld_rsp_jw),
      .ld_rsp_kept(ld_rsp_kept),
      .ld_rsp_single(ld_rsp_single),
      .ld_rsp_valid(ld_rsp_valid),
      .ld_stale(ld_stale),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid(m_axi_arid),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid(m_axi_awid),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_rready(m_axi_rready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wvalid(m_axi_wvalid),
      .st_count(st_count),
      .st_empty(st_empty),
      .st_err_now(st_err_now),
      .st_free(st_free),
      .st_head_elem(st_head_elem),
      .st_head_valid(st_head_valid),
      .st_idle(st_idle),
      .st_owed(st_owed),
      .st_pop(st_pop),
      .st_rsp_addr(st_rsp_addr),
      .st_rsp_elem(st_rsp_elem),
      .st_rsp_err(st_rsp_err),
      .st_rsp_jw(st_rsp_jw),
      .st_rsp_single(st_rsp_single),
      .st_rsp_valid(st_rsp_valid),
      .tail_busy(tail_busy),
      .tail_cpl_cause(tail_cpl_cause),
      .tail_cpl_data(tail_cpl_data),
      .tail_cpl_rob(tail_cpl_rob),
      .tail_cpl_trap(tail_cpl_trap),
      .tail_cpl_valid(tail_cpl_valid),
      .tail_cpl_vstart(tail_cpl_vstart),
      .young_err(young_err)
  );

  // The write channel belongs to the tail while it is busy, and the main context then sees
  // it empty and cannot withdraw a write from it.
  wire            main_rsp_valid = st_rsp_valid && !tail_busy;
  wire            main_err_now = st_err_now && !tail_busy;
  wire            main_head_valid = st_head_valid && !tail_busy;
  wire            main_empty = st_empty || tail_busy;

  // ANSWERS OF THE CURRENT INSTRUCTION
  wire            rsp_valid = store ? main_rsp_valid : ld_rsp_valid;
  wire            rsp_err = rsp_valid && (store ? st_rsp_err : ld_rsp_err);
  wire [    31:0] rsp_addr = store ? st_rsp_addr : ld_rsp_addr;
  wire [JW_W-1:0] rsp_jw = store ? st_rsp_jw : ld_rsp_jw;
  wire [EL_W-1:0] rsp_elem = store ? st_rsp_elem : ld_rsp_elem;
  wire            rsp_single = store ? st_rsp_single : ld_rsp_single;
  wire            path_empty = store ? main_empty : ld_empty;
  wire            rsp_kept = store || ld_rsp_kept;

  // Once a write error is known no further write may reach the bus, so the generator
  // stops in the cycle the answer arrives rather than when the sequencer sees it.
  assign st_err_seen = main_rsp_valid && st_rsp_err;

  // COMPLETIONS
  wire                    main_cpl_valid;
  wire [   RGV_ROB_W-1:0] main_cpl_rob;
  wire [    RGV_XLEN-1:0] main_cpl_data;
  wire                    main_cpl_trap;
  wire [ RGV_CAUSE_W-1:0] main_cpl_cause;
  wire [RGV_VSTART_W-1:0] main_cpl_vstart;

  // INSTRUCTION CONTROL
  rgv_lsu_ctl u_ctl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ds_valid_i       (ds_valid_i),
      .ex_busy_o        (ex_busy_o),
      .ds_op_i          (ds_op_i),
      .ds_masked_i      (ds_masked_i),
      .ds_vd_i          (ds_vd_i),
      .ds_vs2_i         (ds_vs2_i),
      .ds_scalar_i      (ds_scalar_i),
      .ds_rs2_i         (ds_rs2_i),
      .ds_sew_i         (ds_sew_i),
      .ds_vl_i          (ds_vl_i),
      .ds_vstart_i      (ds_vstart_i),
      .ds_rob_i         (ds_rob_i),
      .ds_chk_i         (ds_chk_i),
      .ds_prod_i        (ds_prod_i),
      .ds_mop_i         (ds_mop_i),
      .ds_eew_i         (ds_eew_i),
      .start_o          (start),
      .start_eg_o       (start_eg),
      .start_mask_o     (start_mask),
      .start_index_o    (start_index),
      .store_o          (store),
      .mop_o            (mop),
      .masked_o         (masked),
      .indexed_o        (indexed),
      .vd_o             (vd),
      .vs2_o            (vs2),
      .base_o           (base),
      .deew_o           (deew),
      .rob_o            (rob),
      .chk_o            (chk),
      .prod_o           (prod),
      .jstart_o         (jstart),
      .jlim_o           (jlim),
      .wend_o           (wend),
      .dend_o           (dend),
      .mask_end_o       (mask_end),
      .index_end_o      (index_end),
      .ag_valid_i       (ag_valid),
      .ag_addr_i        (ag_addr),
      .ag_jw_i          (ag_jw),
      .ag_elem_i        (ag_elem),
      .ag_mis_i         (ag_mis),
      .ag_pos_eg_i      (ag_pos_eg),
      .ag_done_i        (ag_done),
      .ag_retrying_i    (ag_retrying),
      .ag_sending_i     (ag_sending),
      .ag_mop_o         (ag_mop),
      .ag_masked_o      (ag_masked),
      .ag_base_o        (ag_base),
      .ag_stride_o      (ag_stride),
      .ag_eew_o         (ag_eew),
      .ag_ieew_o        (ag_ieew),
      .ag_vl_o          (ag_vl),
      .ag_vstart_o      (ag_vstart),
      .ag_young_o       (ag_young),
      .launch_o         (launch),
      .launch_beat_o    (launch_beat),
      .launch_jw_o      (launch_jw),
      .ag_start_o       (ag_start),
      .ag_stop_o        (ag_stop),
      .ag_run_o         (ag_run),
      .ag_take_o        (ag_take),
      .ag_retry_o       (ag_retry),
      .retry_addr_o     (retry_addr),
      .retry_jw_o       (retry_jw),
      .skip_o           (skip_beats),
      .data_avail_o     (data_avail),
      .ld_free_i        (ld_free),
      .st_free_i        (st_free),
      .st_owed_i        (st_owed),
      .st_err_now_i     (main_err_now),
      .st_err_seen_i    (st_err_seen),
      .ld_oldest_valid_i(ld_oldest_valid),
      .ld_oldest_eg_i   (ld_oldest_eg),
      .ld_stale_i       (ld_stale),
      .young_err_i      (young_err),
      .last_grant_i     (last_grant),
      .old_held_i       (old_held),
      .old_done_i       (old_done),
      .old_free_i       (old_free),
      .old_cpl_o        (old_cpl),
      .promote_o        (promote_early),
      .bank_o           (bank),
      .take_bank_o      (take_bank),
      .young_floor_o    (young_floor),
      .young_drop_o     (young_drop),
      .st_head_valid_i  (main_head_valid),
      .st_head_elem_i   (st_head_elem),
      .st_empty_i       (main_empty),
      .st_idle_i        (st_idle),
      .st_queued_i      (st_count != {3'd0, st_pop}),
      .tail_busy_i      (tail_busy),
      .cpl_hold_i       (tail_cpl_valid),
      .handoff_o        (handoff),
      .ld_keep_o        (ld_keep),
      .ld_drain_o       (ld_drain),
      .st_cancel_o      (st_cancel),
      .fault_keep_o     (fault_keep),
      .rsp_valid_i      (rsp_valid),
      .rsp_err_i        (rsp_err),
      .rsp_addr_i       (rsp_addr),
      .rsp_jw_i         (rsp_jw),
      .rsp_elem_i       (rsp_elem),
      .rsp_single_i     (rsp_single),
      .rsp_kept_i       (rsp_kept),
      .path_empty_i     (path_empty),
      .st_done_i        (st_done_q),
      .w_free_i         (w_free_q),
      .w_lost_i         (w_lost),
      .seq_quiet_i      (seq_quiet),
      .data_quiet_i     (data_quiet),
      .seq_pipe_busy_i  (seq_pipe_busy),
      .working_o        (working),
      .fetching_o       (fetching),
      .data_block_o     (data_block),
      .done_eg_o        (done_eg),
      .data_floor_o     (data_floor),
      .rewind_o         (rewind),
      .rewind_eg_o      (rewind_eg),
      .cpl_valid_o      (main_cpl_valid),
      .cpl_rob_o        (main_cpl_rob),
      .cpl_data_o       (main_cpl_data),
      .cpl_trap_o       (main_cpl_trap),
      .cpl_cause_o      (main_cpl_cause),
      .cpl_vstart_o     (main_cpl_vstart),
      .rob_head_i       (rob_head_i),
      .flush_i          (flush_i),
      .stop_valid_o     (stop_valid_o),
      .stop_rob_o       (stop_rob_o),
      .stop_vstart_o    (stop_vstart_o)
  );



  assign cpl_valid_o  = tail_cpl_valid || main_cpl_valid;
  assign cpl_rob_o    = tail_cpl_valid ? tail_cpl_rob : main_cpl_rob;
  assign cpl_data_o   = tail_cpl_valid ? tail_cpl_data : main_cpl_data;
  assign cpl_trap_o   = tail_cpl_valid ? tail_cpl_trap : main_cpl_trap;
  assign cpl_cause_o  = tail_cpl_valid ? tail_cpl_cause : main_cpl_cause;
  assign cpl_vstart_o = tail_cpl_valid ? tail_cpl_vstart : main_cpl_vstart;

  // MICRO-OP SEQUENCER

  rgv_lsu_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .start_eg_i   (start_eg),
      .start_mask_i (start_mask),
      .start_index_i(start_index),
      .store_i      (store),
      .masked_i     (masked),
      .indexed_i    (indexed),
      .vd_i         (vd),
      .vs2_i        (vs2),
      .eew_i        (deew),
      .jstart_i     (jstart),
      .jlim_i       (jlim),
      .wend_i       (wend),
      .dend_i       (dend),
      .mask_end_i   (mask_end),
      .index_end_i  (index_end),
      .chk_i        (chk),
      .rob_i        (rob),
      .prod_i       (prod),
      .working_i    (working),
      .fetching_i   (fetching),
      .data_block_i (data_block),
      .done_eg_i    (done_eg),
      .data_floor_i (data_floor),
      .pos_index_i  (ag_pos_index),
      .rewind_i     (rewind),
      .rewind_eg_i  (rewind_eg),
      .gr_req_o     (gr_req_o),
      .gr_rd_en_o   (gr_rd_en_o),
      .gr_rd_addr_o (gr_rd_addr_o),
      .gr_rd_chk_o  (gr_rd_chk_o),
      .gr_wr_en_o   (gr_wr_en_o),
      .gr_wr_addr_o (gr_wr_addr_o),
      .gr_rob_o     (gr_rob_o),
      .gr_prod_o    (gr_prod_o),
      .gr_gnt_i     (gr_gnt_i),
      .rp_kill_i    (rp_kill_i),
      .rp_squash_i  (rp_squash_i),
      .rp_wbkill_i  (rp_wbkill_i),
      .flush_i      (flush_i),
      .ex_opd_i     (ex_opd_i),
      .mask_o       (mask_q),
      .mask_done_o  (mk_done_q),
      .index_o      (index_q),
      .index_done_o (ix_done_q),
      .data_done_o  (st_done_q),
      .fill_o       (st_fill),
      .fill_slot_o  (st_fill_slot),
      .load_slot_o  (ld_slot),
      .load_data_i  (ld_data),
      .wb_data_o    (wb_data_o),
      .wb_bmask_o   (wb_bmask_o),
      .write_free_o (w_free_q),
      .quiet_o      (seq_quiet),
      .pipe_busy_o  (seq_pipe_busy),
      .data_quiet_o (data_quiet),
      .write_lost_o (w_lost),
      .promote_i    (promote_early),
      .last_grant_o (last_grant),
      .old_held_o   (old_held),
      .old_done_o   (old_done),
      .old_free_o   (old_free),
      .old_cpl_i    (old_cpl),
      .load_old_o   (load_old)
  );
  // The unit holds one instruction at a time and never receives a WAR record.
  assign ex_idle_o  = !ex_busy_o;
  assign gr_wr_ok_o = 1'b1;

endmodule
