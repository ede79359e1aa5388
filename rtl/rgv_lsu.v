// Load-store unit: dispatch, micro-op sequencer, fault resolution and completion around the AXI4 manager.
module rgv_lsu (
    clk_i,
    rst_ni,
    ds_valid_i,
    ex_busy_o,
    ds_op_i,
    ds_masked_i,
    ds_vd_i,
    ds_vs2_i,
    ds_scalar_i,
    ds_rs2_i,
    ds_sew_i,
    ds_lmul_i,
    ds_vl_i,
    ds_vstart_i,
    ds_rob_i,
    ds_chk_i,
    ds_prod_i,
    ds_mop_i,
    ds_eew_i,
    gr_req_o,
    gr_rd_en_o,
    gr_rd_addr_o,
    gr_rd_chk_o,
    gr_wr_en_o,
    gr_wr_addr_o,
    gr_rob_o,
    gr_prod_o,
    gr_gnt_i,
    ex_opd_i,
    wb_data_o,
    wb_bmask_o,
    cpl_valid_o,
    cpl_rob_o,
    cpl_data_o,
    cpl_trap_o,
    cpl_cause_o,
    cpl_vstart_o,
    rob_head_i,
    rp_kill_i,
    rp_squash_i,
    rp_wbkill_i,
    flush_i,
    stop_valid_o,
    stop_rob_o,
    stop_vstart_o,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  `include "rgv_defines.vh"

  localparam integer JW_W = 12;  // signed register byte offset
  localparam integer EL_W = 10;  // element index, 0 to 512
  localparam integer PEG_W = 8;  // signed element group position
  localparam integer PTR_W = 6;  // element group pointer, 0 to 32
  localparam integer MASK_W = 512;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_RUN = 3'd1;
  localparam [2:0] S_MISWAIT = 3'd2;  // misaligned element found, older answers still due
  localparam [2:0] S_DRAIN = 3'd3;  // error answer seen, collecting the rest
  localparam [2:0] S_RETRY = 3'd4;
  localparam [2:0] S_FAULT = 3'd5;
  localparam [2:0] S_CPL = 3'd6;


  input wire clk_i;
  input wire rst_ni;

  // dispatch
  input wire ds_valid_i;
  output wire ex_busy_o;
  input wire [RGV_OP_W-1:0] ds_op_i;
  input wire ds_masked_i;
  input wire [RGV_REG_W-1:0] ds_vd_i;
  input wire [RGV_REG_W-1:0] ds_vs2_i;
  input wire [RGV_XLEN-1:0] ds_scalar_i;
  input wire [RGV_XLEN-1:0] ds_rs2_i;
  input wire [RGV_SEW_W-1:0] ds_sew_i;
  input wire [RGV_LMUL_W-1:0] ds_lmul_i;
  input wire [RGV_VL_W-1:0] ds_vl_i;
  input wire [RGV_VSTART_W-1:0] ds_vstart_i;
  input wire [RGV_ROB_W-1:0] ds_rob_i;
  input wire [RGV_CHK_W-1:0] ds_chk_i;
  input wire [RGV_NUNIT-1:0] ds_prod_i;
  input wire [RGV_MOP_W-1:0] ds_mop_i;
  input wire [RGV_EEW_W-1:0] ds_eew_i;

  // micro-op request and grant
  output wire gr_req_o;
  output wire [RGV_NRD-1:0] gr_rd_en_o;
  output wire [RGV_RD_ADDRS_W-1:0] gr_rd_addr_o;
  output wire [RGV_NRD-1:0] gr_rd_chk_o;
  output wire gr_wr_en_o;
  output wire [RGV_EGA_W-1:0] gr_wr_addr_o;
  output wire [RGV_ROB_W-1:0] gr_rob_o;
  output wire [RGV_NUNIT-1:0] gr_prod_o;
  input wire gr_gnt_i;

  // operands and write-back
  input wire [RGV_OPNDS_W-1:0] ex_opd_i;
  output wire [RGV_EG_W-1:0] wb_data_o;
  output wire [RGV_EG_W-1:0] wb_bmask_o;

  // completion
  output wire cpl_valid_o;
  output wire [RGV_ROB_W-1:0] cpl_rob_o;
  output wire [RGV_XLEN-1:0] cpl_data_o;
  output wire cpl_trap_o;
  output wire [RGV_CAUSE_W-1:0] cpl_cause_o;
  output wire [RGV_VSTART_W-1:0] cpl_vstart_o;

  // ordering, replay and trap
  input wire [RGV_ROB_W-1:0] rob_head_i;
  input wire rp_kill_i;
  input wire rp_squash_i;
  input wire rp_wbkill_i;
  input wire flush_i;
  output wire stop_valid_o;
  output wire [RGV_ROB_W-1:0] stop_rob_o;
  output wire [RGV_VSTART_W-1:0] stop_vstart_o;

  // AXI4 manager
  output wire [RGV_AXI_ID_W-1:0] m_axi_awid;
  output wire [RGV_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [RGV_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [RGV_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [RGV_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [RGV_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [RGV_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [RGV_AXI_ID_W-1:0] m_axi_bid;
  input wire [RGV_AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [RGV_AXI_ID_W-1:0] m_axi_arid;
  output wire [RGV_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [RGV_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [RGV_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [RGV_AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [RGV_AXI_ID_W-1:0] m_axi_rid;
  input wire [RGV_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [RGV_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // vl never exceeds VLMAX, so the group size is not needed.
  wire unused_inputs = &{1'b0, ds_lmul_i};

  // DISPATCH DECODE
  wire ds_store = (ds_op_i == RGV_LSU_STORE);
  wire ds_indexed = (ds_mop_i == RGV_MOP_INDEXED);
  wire [1:0] ds_deew = ds_indexed ? ds_sew_i : ds_eew_i;
  wire ds_empty = (ds_vl_i == 10'd0) || ({1'b0, ds_vstart_i} >= ds_vl_i);
  wire [JW_W-1:0] ds_jstart = {3'd0, ds_vstart_i} << ds_deew;
  wire [JW_W-1:0] ds_jend = {2'd0, ds_vl_i} << ds_deew;
  wire [JW_W-1:0] ds_jlast = ds_jend - 12'd1;
  wire [JW_W-1:0] ds_istart = {3'd0, ds_vstart_i} << ds_eew_i;
  wire [JW_W-1:0] ds_ilast = ({2'd0, ds_vl_i} << ds_eew_i) - 12'd1;
  wire [EL_W-1:0] ds_vl_last = ds_vl_i - 10'd1;

  // INSTRUCTION
  reg [2:0] state_q;
  reg start_q;
  reg store_q;
  reg [1:0] mop_q;
  reg masked_q;
  reg [RGV_REG_W-1:0] vd_q;
  reg [RGV_REG_W-1:0] vs2_q;
  reg [31:0] base_q;
  reg [31:0] stride_q;
  reg [1:0] deew_q;
  reg [1:0] ieew_q;
  reg [9:0] vl_q;
  reg [8:0] vstart_q;
  reg [RGV_ROB_W-1:0] rob_q;
  reg [3:0] chk_q;
  reg [RGV_NUNIT-1:0] prod_q;
  reg [JW_W-1:0] jstart_q;
  reg [JW_W-1:0] jlim_q;  // register bytes below this may be written
  reg [PTR_W-1:0] first_eg_q;
  reg [PTR_W-1:0] wend_q;  // load write-back stops below this group
  reg [PTR_W-1:0] dend_q;  // store data groups end
  reg [2:0] mk_end_q;
  reg [PTR_W-1:0] ix_end_q;

  // FAULT RECORD
  reg [7:0] beat_ok_q;  // beats after the failed one answered OKAY while draining
  reg fault_mis_q;
  reg [31:0] fault_addr_q;
  reg [JW_W-1:0] fault_jw_q;
  reg [EL_W-1:0] fault_elem_q;
  reg fault_single_q;
  reg trap_q;
  reg [31:0] tval_q;

  // SEQUENCER OUTPUTS
  wire [MASK_W-1:0] mask_q;
  wire [MASK_W-1:0] index_q;
  wire [2:0] mk_done_q;
  wire [PTR_W-1:0] ix_done_q;
  wire [PTR_W-1:0] st_done_q;
  wire [PTR_W-1:0] w_free_q;
  wire seq_quiet;
  wire data_quiet;


  wire busy = (state_q != S_IDLE);
  wire ds_take = ds_valid_i && !ex_busy_o;
  wire working = busy && (state_q != S_CPL);
  wire indexed_q = (mop_q == RGV_MOP_INDEXED);
  wire unit_q = (mop_q == RGV_MOP_UNIT);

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
  wire ag_retry;
  wire ag_retrying;
  wire ld_free;
  wire st_free;
  wire st_owed;

  wire oldest = (rob_q == rob_head_i);
  wire st_err_now;
  wire st_err_seen;
  wire take_err;
  // Nothing is taken in the flush cycle, because the channel would hold it as a live
  // transaction of the next instruction.
  wire                ag_run = (state_q == S_RUN) && !flush_i &&
                               (store_q ? (oldest && !st_err_now && !st_err_seen) : !st_owed);
  wire ag_take = ag_run && ag_valid && (store_q ? st_free : ld_free);
  wire ag_stop = flush_i || (state_q == S_CPL);
  reg rewind_due_q;  // store data reads restart at the failed beat once quiet
  wire [PTR_W-1:0] data_avail = !store_q ? 6'd32 : rewind_due_q ? 6'd0 : st_done_q;

  rgv_lsu_agen u_agen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mop_i        (mop_q),
      .masked_i     (masked_q),
      .eew_i        (deew_q),
      .ieew_i       (ieew_q),
      .base_i       (base_q),
      .stride_i     (stride_q),
      .vstart_i     (vstart_q),
      .vl_i         (vl_q),
      .start_i      (start_q),
      .stop_i       (ag_stop),
      .run_i        (ag_run),
      .take_i       (ag_take),
      .retry_i      (ag_retry),
      .retry_addr_i (fault_addr_q),
      .retry_jw_i   (fault_jw_q),
      .skip_i       (beat_ok_q),
      .mask_i       (mask_q),
      .mask_avail_i (mk_done_q),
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
      .done_o       (ag_done)
  );

  // READ CHANNEL
  wire             ld_rsp_valid;
  wire             ld_rsp_err;
  wire [     31:0] ld_rsp_addr;
  wire [ JW_W-1:0] ld_rsp_jw;
  wire [ EL_W-1:0] ld_rsp_elem;
  wire             ld_rsp_single;
  wire             ld_oldest_valid;
  wire [PEG_W-1:0] ld_oldest_eg;
  wire             ld_empty;
  wire [      2:0] ld_slot;
  wire [    127:0] ld_data;
  wire             ld_rsp_kept;
  wire             ld_keep = (state_q == S_RUN) || (state_q == S_MISWAIT) || (state_q == S_DRAIN);

  rgv_lsu_ld u_ld (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (ag_take && !store_q),
      .addr_i        (ag_addr),
      .size_i        (ag_size),
      .jw_i          (ag_jw),
      .lanes_i       (ag_lanes),
      .elem_i        (ag_elem),
      .single_i      (ag_single),
      .free_o        (ld_free),
      .flush_i       (flush_i),
      .keep_i        (ld_keep),
      .drain_i       (state_q == S_DRAIN),
      .wfree_i       (w_free_q),
      .rsp_valid_o   (ld_rsp_valid),
      .rsp_err_o     (ld_rsp_err),
      .rsp_addr_o    (ld_rsp_addr),
      .rsp_jw_o      (ld_rsp_jw),
      .rsp_elem_o    (ld_rsp_elem),
      .rsp_single_o  (ld_rsp_single),
      .rsp_kept_o    (ld_rsp_kept),
      .oldest_valid_o(ld_oldest_valid),
      .oldest_eg_o   (ld_oldest_eg),
      .empty_o       (ld_empty),
      .buf_slot_i    (ld_slot),
      .buf_data_o    (ld_data),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // WRITE CHANNEL
  wire            st_rsp_valid;
  wire            st_rsp_err;
  wire [    31:0] st_rsp_addr;
  wire [JW_W-1:0] st_rsp_jw;
  wire [EL_W-1:0] st_rsp_elem;
  wire            st_rsp_single;
  wire            st_head_valid;
  wire [EL_W-1:0] st_head_elem;
  wire            st_empty;
  wire            st_fill;
  wire [     2:0] st_fill_slot;

  rgv_lsu_st u_st (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_i       (ag_take && store_q),
      .addr_i       (ag_addr),
      .size_i       (ag_size),
      .jw_i         (ag_jw),
      .lanes_i      (ag_lanes),
      .elem_i       (ag_elem),
      .single_i     (ag_single),
      .free_o       (st_free),
      .flush_i      (flush_i),
      .cancel_i     ((state_q == S_DRAIN) || st_err_now || st_err_seen),
      .retry_i      (ag_retrying),
      .fault_keep_i (take_err && store_q),
      .fill_i       (st_fill),
      .fill_slot_i  (st_fill_slot),
      .fill_data_i  (ex_opd_i[RGV_SLOT_VD*RGV_EG_W+:RGV_EG_W]),
      .rsp_valid_o  (st_rsp_valid),
      .rsp_err_o    (st_rsp_err),
      .rsp_addr_o   (st_rsp_addr),
      .rsp_jw_o     (st_rsp_jw),
      .rsp_elem_o   (st_rsp_elem),
      .rsp_single_o (st_rsp_single),
      .err_now_o    (st_err_now),
      .head_valid_o (st_head_valid),
      .head_elem_o  (st_head_elem),
      .empty_o      (st_empty),
      .owed_o       (st_owed),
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
      .m_axi_bready (m_axi_bready)
  );

  // ANSWERS OF THE CURRENT INSTRUCTION
  wire            rsp_valid = store_q ? st_rsp_valid : ld_rsp_valid;
  wire            rsp_err = rsp_valid && (store_q ? st_rsp_err : ld_rsp_err);
  wire [    31:0] rsp_addr = store_q ? st_rsp_addr : ld_rsp_addr;
  wire [JW_W-1:0] rsp_jw = store_q ? st_rsp_jw : ld_rsp_jw;
  wire [EL_W-1:0] rsp_elem = store_q ? st_rsp_elem : ld_rsp_elem;
  wire            rsp_single = store_q ? st_rsp_single : ld_rsp_single;
  wire            path_empty = store_q ? st_empty : ld_empty;
  wire            rsp_kept = store_q || ld_rsp_kept;

  // Once a write error is known no further write may reach the bus, so the generator
  // stops in the cycle the answer arrives rather than when the sequencer sees it.
  assign st_err_seen = st_rsp_valid && st_rsp_err;

  // COMPLETED ELEMENT GROUPS
  // Transactions touch groups in increasing order, so every group below the lowest one
  // the oldest transaction in flight can touch has all its data.
  reg [PEG_W-1:0] done_eg;
  always @* begin
    case (state_q)
      S_FAULT: done_eg = 8'd32;
      S_DRAIN, S_RETRY: done_eg = fault_jw_q[JW_W-1:4];
      default: done_eg = ld_oldest_valid ? ld_oldest_eg : ag_pos_eg;
    endcase
  end

  wire [PTR_W-1:0] data_floor = ag_pos_eg[PEG_W-1] ? first_eg_q :
                                (ag_pos_eg[PTR_W-1:0] < first_eg_q) ? first_eg_q : ag_pos_eg[PTR_W-1:0];
  wire draining = (state_q == S_DRAIN) || (state_q == S_RETRY);
  wire data_block = draining || rewind_due_q;
  wire resolving = draining || (state_q == S_MISWAIT) || (state_q == S_FAULT) || ag_retrying;

  // MICRO-OP SEQUENCER
  wire retry_go;
  wire rewind_go;
  wire [PTR_W-1:0] retry_floor;
  wire seq_pipe_busy;

  rgv_lsu_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (ds_take),
      .start_eg_i   (ds_jstart[9:4]),
      .start_mask_i ({1'b0, ds_vstart_i[8:7]}),
      .start_index_i(ds_istart[9:4]),
      .store_i      (store_q),
      .masked_i     (masked_q),
      .indexed_i    (indexed_q),
      .vd_i         (vd_q),
      .vs2_i        (vs2_q),
      .eew_i        (deew_q),
      .jstart_i     (jstart_q),
      .jlim_i       (jlim_q),
      .wend_i       (wend_q),
      .dend_i       (dend_q),
      .mask_end_i   (mk_end_q),
      .index_end_i  (ix_end_q),
      .chk_i        (chk_q),
      .rob_i        (rob_q),
      .prod_i       (prod_q),
      .working_i    (working),
      .fetching_i   (working && (state_q != S_FAULT)),
      .data_block_i (data_block),
      .done_eg_i    (done_eg),
      .data_floor_i (data_floor),
      .pos_index_i  (ag_pos_index),
      .rewind_i     (rewind_go),
      .rewind_eg_i  (retry_floor),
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
      .data_quiet_o (data_quiet)
  );
  // A store that faults completes with its data reads still held for a stopped grant, and
  // the unit takes no new instruction until they are gone.
  assign ex_busy_o = busy || seq_pipe_busy;

  // FAULT RESOLUTION
  wire run_like = (state_q == S_RUN) || (state_q == S_MISWAIT);
  assign take_err = run_like && rsp_err;
  assign retry_go = (state_q == S_RETRY);
  assign ag_retry = retry_go;
  assign rewind_go = rewind_due_q && data_quiet;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rewind_due_q <= 1'b0;
    else if (flush_i || ds_take || rewind_go) rewind_due_q <= 1'b0;
    else if (retry_go && store_q) rewind_due_q <= 1'b1;
  end

  wire [PEG_W-1:0] fault_eg = fault_jw_q[JW_W-1:4];
  assign retry_floor = fault_eg[PEG_W-1] ? first_eg_q :
                                 (fault_eg[PTR_W-1:0] < first_eg_q) ? first_eg_q : fault_eg[PTR_W-1:0];
  wire [JW_W-1:0] fault_j = {2'd0, fault_elem_q} << deew_q;
  wire [JW_W-1:0] fault_jlast = fault_j - 12'd1;
  wire [PTR_W-1:0] fault_wend = (fault_j == jstart_q) ? first_eg_q : (fault_jlast[9:4] + 6'd1);
  wire [31:0] elem_addr = base_q + ({22'd0, fault_elem_q} << deew_q);
  wire load_done = (w_free_q >= wend_q);
  wire finished = ag_done && path_empty && seq_quiet && (store_q || load_done);

  // A beat after the failed one that was answered OKAY while draining (and, for a load, whose
  // data was kept) is not sent again when the access continues after a clean retry.
  wire [JW_W-1:0] ok_dist = rsp_jw - fault_jw_q;
  wire [2:0] ok_index = ok_dist[6:4] - 3'd1;
  wire ok_mark = (state_q == S_DRAIN) && rsp_valid && !rsp_err && !rsp_single && rsp_kept;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_ok_q <= 8'd0;
    else if (take_err) beat_ok_q <= 8'd0;
    else if (ok_mark) beat_ok_q[ok_index] <= 1'b1;
  end

  // SEQUENCER STATE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      start_q <= 1'b0;
      store_q <= 1'b0;
      mop_q <= RGV_MOP_UNIT;
      masked_q <= 1'b0;
      vd_q <= {RGV_REG_W{1'b0}};
      vs2_q <= {RGV_REG_W{1'b0}};
      base_q <= 32'd0;
      stride_q <= 32'd0;
      deew_q <= RGV_SEW_8;
      ieew_q <= RGV_SEW_8;
      vl_q <= 10'd0;
      vstart_q <= 9'd0;
      rob_q <= {RGV_ROB_W{1'b0}};
      chk_q <= 4'd0;
      prod_q <= {RGV_NUNIT{1'b0}};
      jstart_q <= {JW_W{1'b0}};
      jlim_q <= {JW_W{1'b0}};
      first_eg_q <= {PTR_W{1'b0}};
      wend_q <= {PTR_W{1'b0}};
      dend_q <= {PTR_W{1'b0}};
      mk_end_q <= 3'd0;
      ix_end_q <= {PTR_W{1'b0}};
      fault_mis_q <= 1'b0;
      fault_addr_q <= 32'd0;
      fault_jw_q <= {JW_W{1'b0}};
      fault_elem_q <= {EL_W{1'b0}};
      fault_single_q <= 1'b0;
      trap_q <= 1'b0;
      tval_q <= 32'd0;
    end else if (flush_i) begin
      state_q <= S_IDLE;
      start_q <= 1'b0;
    end else if (ds_take) begin
      state_q <= ds_empty ? S_CPL : S_RUN;
      start_q <= !ds_empty;
      store_q <= ds_store;
      mop_q <= ds_mop_i;
      masked_q <= ds_masked_i;
      vd_q <= ds_vd_i;
      vs2_q <= ds_vs2_i;
      base_q <= ds_scalar_i;
      stride_q <= ds_rs2_i;
      deew_q <= ds_deew;
      ieew_q <= ds_eew_i;
      vl_q <= ds_vl_i;
      vstart_q <= ds_vstart_i;
      rob_q <= ds_rob_i;
      chk_q <= ds_chk_i;
      prod_q <= ds_prod_i;
      jstart_q <= ds_jstart;
      jlim_q <= ds_jend;
      first_eg_q <= ds_jstart[9:4];
      wend_q <= ds_jlast[9:4] + 6'd1;
      dend_q <= ds_jlast[9:4] + 6'd1;
      mk_end_q <= {1'b0, ds_vl_last[8:7]} + 3'd1;
      ix_end_q <= ds_ilast[9:4] + 6'd1;
      trap_q <= 1'b0;
    end else begin
      start_q <= 1'b0;

      case (state_q)
        S_RUN, S_MISWAIT: begin
          if (take_err) begin
            state_q <= S_DRAIN;
            fault_mis_q <= 1'b0;
            fault_addr_q <= rsp_addr;
            fault_jw_q <= rsp_jw;
            fault_elem_q <= rsp_elem;
            fault_single_q <= rsp_single;
          end else if ((state_q == S_RUN) && ag_mis) begin
            state_q <= S_MISWAIT;
            fault_mis_q <= 1'b1;
            fault_addr_q <= ag_addr;
            fault_jw_q <= ag_jw;
            fault_elem_q <= ag_elem;
            fault_single_q <= 1'b1;
          end else if (state_q == S_MISWAIT) begin
            if (path_empty) begin
              state_q <= S_FAULT;
              jlim_q  <= fault_j;
              wend_q  <= fault_wend;
            end
          end else if (finished) begin
            state_q <= S_CPL;
          end
        end
        S_DRAIN: begin
          if (path_empty) begin
            state_q <= fault_single_q ? S_FAULT : S_RETRY;
            if (fault_single_q) begin
              jlim_q <= fault_j;
              wend_q <= fault_wend;
            end
          end
        end
        S_RETRY: begin
          if (retry_go) state_q <= S_RUN;
        end
        S_FAULT: begin
          // a load first writes the groups below the faulting element
          if (store_q || (seq_quiet && (w_free_q >= wend_q))) begin
            state_q <= S_CPL;
            trap_q  <= 1'b1;
            tval_q  <= (unit_q && !fault_mis_q) ? elem_addr : fault_addr_q;
          end
        end
        S_CPL:   state_q <= S_IDLE;
        default: ;
      endcase
    end
  end

  // COMPLETION
  reg [4:0] cause;
  always @* begin
    case ({
      store_q, fault_mis_q
    })
      2'b00:   cause = RGV_CAUSE_LOAD_ACCESS;
      2'b01:   cause = RGV_CAUSE_LOAD_MISALIGNED;
      2'b10:   cause = RGV_CAUSE_STORE_ACCESS;
      default: cause = RGV_CAUSE_STORE_MISALIGNED;
    endcase
  end

  assign cpl_valid_o = (state_q == S_CPL);
  assign cpl_rob_o = rob_q;
  assign cpl_trap_o = trap_q;
  assign cpl_data_o = trap_q ? tval_q : 32'd0;
  assign cpl_cause_o = trap_q ? cause : 5'd0;
  assign cpl_vstart_o = trap_q ? fault_elem_q[8:0] : 9'd0;

  // STOP POINT
  wire [JW_W-1:0] wfree_j = {2'd0, w_free_q, 4'd0};
  wire [JW_W-1:0] wfree_elem = wfree_j >> deew_q;
  wire [EL_W-1:0] load_stop = (wfree_elem[EL_W-1:0] < {1'b0, vstart_q}) ? {1'b0, vstart_q}
                                                                      : wfree_elem[EL_W-1:0];
  reg [EL_W-1:0] store_stop;
  always @* begin
    if (draining) store_stop = fault_elem_q;
    else if (st_head_valid) store_stop = st_head_elem;
    else store_stop = ag_elem;
  end
  assign stop_vstart_o = store_q ? store_stop[8:0] : load_stop[8:0];
  // A store's stop point is final only once nothing it sent is unanswered and no access
  // fault is being resolved, so an earlier access fault wins over a register-file error.
  assign stop_valid_o = working && (!store_q || (st_empty && !resolving));
  assign stop_rob_o = rob_q;

  // Byte offsets stay below 512 and groups below 32, so the
  // remaining bits of these values are never needed.
  wire unused_bits = &{
    1'b0,
    ds_jlast[JW_W-1:10],
    ds_jlast[3:0],
    ds_istart[JW_W-1:10],
    ds_istart[3:0],
    ds_ilast[JW_W-1:10],
    ds_ilast[3:0],
    ds_vl_last[EL_W-1],
    ds_vl_last[6:0],
    fault_jlast[JW_W-1:10],
    ok_dist[JW_W-1:7],
    ok_dist[3:0],
    fault_jlast[3:0],
    wfree_elem[JW_W-1:EL_W],
    load_stop[EL_W-1],
    store_stop[EL_W-1]
  };

endmodule
