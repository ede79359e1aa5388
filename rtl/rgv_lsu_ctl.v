// Load-store instruction control: dispatch, fault resolution, completion and stop point.
`include "rgv_widths.vh"

module rgv_lsu_ctl #(
    parameter integer JW_W   = 12,  // signed register byte offset
    parameter integer EL_W   = 10,  // element index, 0 to 512
    parameter integer PEG_W  = 8,   // signed element group position
    parameter integer PTR_W  = 6,   // element group pointer, 0 to 32
    parameter integer MK_W   = 3,   // mask element groups, 0 to 4
    parameter integer SKIP_W = 32   // beats after a failed one
) (
    input wire clk_i,
    input wire rst_ni,
    // dispatch
    input wire ds_valid_i,
    output wire ex_busy_o,
    input wire [`RGV_OP_W-1:0] ds_op_i,
    input wire ds_masked_i,
    input wire [`RGV_REG_W-1:0] ds_vd_i,
    input wire [`RGV_REG_W-1:0] ds_vs2_i,
    input wire [`RGV_XLEN-1:0] ds_scalar_i,
    input wire [`RGV_XLEN-1:0] ds_rs2_i,
    input wire [`RGV_SEW_W-1:0] ds_sew_i,
    input wire [`RGV_VL_W-1:0] ds_vl_i,
    input wire [`RGV_VSTART_W-1:0] ds_vstart_i,
    input wire [`RGV_ROB_W-1:0] ds_rob_i,
    input wire [`RGV_CHK_W-1:0] ds_chk_i,
    input wire [`RGV_NUNIT-1:0] ds_prod_i,
    input wire [`RGV_MOP_W-1:0] ds_mop_i,
    input wire [`RGV_EEW_W-1:0] ds_eew_i,
    // instruction
    output wire start_o,
    output wire [PTR_W-1:0] start_eg_o,
    output wire [MK_W-1:0] start_mask_o,
    output wire [PTR_W-1:0] start_index_o,
    output wire store_o,
    output wire [`RGV_MOP_W-1:0] mop_o,
    output wire masked_o,
    output wire indexed_o,
    output wire [`RGV_REG_W-1:0] vd_o,
    output wire [`RGV_REG_W-1:0] vs2_o,
    output wire [`RGV_XLEN-1:0] base_o,
    output wire [`RGV_EEW_W-1:0] deew_o,
    output wire [`RGV_ROB_W-1:0] rob_o,
    output wire [`RGV_CHK_W-1:0] chk_o,
    output wire [`RGV_NUNIT-1:0] prod_o,
    output wire [JW_W-1:0] jstart_o,
    output wire [JW_W-1:0] jlim_o,
    output wire [PTR_W-1:0] wend_o,
    output wire [PTR_W-1:0] dend_o,
    output wire [MK_W-1:0] mask_end_o,
    output wire [PTR_W-1:0] index_end_o,
    // address generator
    input wire ag_valid_i,
    input wire [`RGV_XLEN-1:0] ag_addr_i,
    input wire [JW_W-1:0] ag_jw_i,
    input wire [EL_W-1:0] ag_elem_i,
    input wire ag_mis_i,
    input wire [PEG_W-1:0] ag_pos_eg_i,
    input wire ag_done_i,
    input wire ag_retrying_i,
    input wire ag_sending_i,
    output wire [`RGV_MOP_W-1:0] ag_mop_o,
    output wire ag_masked_o,
    output wire [`RGV_XLEN-1:0] ag_base_o,
    output wire [`RGV_XLEN-1:0] ag_stride_o,
    output wire [`RGV_EEW_W-1:0] ag_eew_o,
    output wire [`RGV_EEW_W-1:0] ag_ieew_o,
    output wire [`RGV_VL_W-1:0] ag_vl_o,
    output wire [`RGV_VSTART_W-1:0] ag_vstart_o,
    output wire ag_young_o,  // the generator forms the younger load's reads
    output wire launch_o,
    output wire [`RGV_XLEN-1:0] launch_beat_o,
    output wire [JW_W-1:0] launch_jw_o,
    output wire ag_start_o,
    output wire ag_stop_o,
    output wire ag_run_o,
    output wire ag_take_o,
    output wire ag_retry_o,
    output wire [`RGV_XLEN-1:0] retry_addr_o,
    output wire [JW_W-1:0] retry_jw_o,
    output wire [SKIP_W-1:0] skip_o,
    output wire [PTR_W-1:0] data_avail_o,
    // channels
    input wire ld_free_i,
    input wire st_free_i,
    input wire st_owed_i,
    input wire st_err_now_i,
    input wire st_err_seen_i,
    input wire ld_oldest_valid_i,
    input wire [PEG_W-1:0] ld_oldest_eg_i,
    input wire ld_stale_i,  // answers of a dropped younger load are still due
    input wire young_err_i,  // an error answer of the younger load waits in the response stage
    input wire last_grant_i,  // the main context's last write micro-op is granted
    input wire old_held_i,  // an older load's last writes are still in the sequencer
    input wire old_done_i,
    input wire [PTR_W-1:0] old_free_i,
    output wire old_cpl_o,
    output wire promote_o,
    output wire bank_o,
    output wire take_bank_o,
    output wire [PTR_W-1:0] young_floor_o,
    output wire young_drop_o,
    input wire st_head_valid_i,
    input wire [EL_W-1:0] st_head_elem_i,
    input wire st_empty_i,
    input wire st_idle_i,  // every write taken has been accepted
    input wire st_queued_i,  // a write is unanswered after this cycle
    input wire tail_busy_i,
    input wire cpl_hold_i,  // the write tail completes in this cycle
    output wire handoff_o,
    output wire ld_keep_o,
    output wire ld_drain_o,
    output wire st_cancel_o,
    output wire fault_keep_o,
    // answer of the current instruction
    input wire rsp_valid_i,
    input wire rsp_err_i,
    input wire [`RGV_XLEN-1:0] rsp_addr_i,
    input wire [JW_W-1:0] rsp_jw_i,
    input wire [EL_W-1:0] rsp_elem_i,
    input wire rsp_single_i,
    input wire rsp_kept_i,
    input wire path_empty_i,
    // sequencer
    input wire [PTR_W-1:0] st_done_i,
    input wire [PTR_W-1:0] w_free_i,
    input wire w_lost_i,
    input wire seq_quiet_i,
    input wire data_quiet_i,
    input wire seq_pipe_busy_i,
    output wire working_o,
    output wire fetching_o,
    output wire data_block_o,
    output wire [PEG_W-1:0] done_eg_o,
    output wire [PTR_W-1:0] data_floor_o,
    output wire rewind_o,
    output wire [PTR_W-1:0] rewind_eg_o,
    // completion
    output wire cpl_valid_o,
    output wire [`RGV_ROB_W-1:0] cpl_rob_o,
    output wire [`RGV_XLEN-1:0] cpl_data_o,
    output wire cpl_trap_o,
    output wire [`RGV_CAUSE_W-1:0] cpl_cause_o,
    output wire [`RGV_VSTART_W-1:0] cpl_vstart_o,
    // ordering, trap and stop point
    input wire [`RGV_ROB_W-1:0] rob_head_i,
    input wire flush_i,
    output wire stop_valid_o,
    output wire [`RGV_ROB_W-1:0] stop_rob_o,
    output wire [`RGV_VSTART_W-1:0] stop_vstart_o
);

  `include "rgv_defines.vh"

  localparam integer BEATS = 33;  // unit-stride beats of an access at any base

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_RUN = 3'd1;
  localparam [2:0] S_MISWAIT = 3'd2;  // misaligned element found, older answers still due
  localparam [2:0] S_DRAIN = 3'd3;  // error answer seen, collecting the rest
  localparam [2:0] S_RETRY = 3'd4;
  localparam [2:0] S_FAULT = 3'd5;
  localparam [2:0] S_CPL = 3'd6;

  // LOAD OVERLAP
  wire agen_young_q;
  wire bank_q;
  wire old_cpl;
  wire [RGV_ROB_W-1:0] ot_rob_q;
  wire [EL_W-1:0] ot_stop;
  wire promote;
  wire promote_early;
  wire [31:0] y_base_q;
  wire [3:0] y_chk_q;
  wire [1:0] y_eew_q;
  wire y_masked_q;
  wire [RGV_NUNIT-1:0] y_prod_q;
  wire y_restart_q;
  wire [RGV_ROB_W-1:0] y_rob_q;
  wire [1:0] y_sew_q;
  wire [31:0] y_stride_q;
  wire y_valid_q;
  wire [RGV_REG_W-1:0] y_vd_q;
  wire [9:0] y_vl_q;
  wire [RGV_REG_W-1:0] y_vs2_q;
  wire [8:0] y_vstart_q;
  wire main_hold = cpl_hold_i || old_held_i;  // an older completion goes first

  // DISPATCH DECODE
  wire in_store = !promote && (ds_op_i == RGV_LSU_STORE);
  wire [1:0] in_mop = promote ? RGV_MOP_UNIT : ds_mop_i;
  wire in_masked = promote ? y_masked_q : ds_masked_i;
  wire [RGV_REG_W-1:0] in_vd = promote ? y_vd_q : ds_vd_i;
  wire [RGV_REG_W-1:0] in_vs2 = promote ? y_vs2_q : ds_vs2_i;
  wire [31:0] in_base = promote ? y_base_q : ds_scalar_i;
  wire [31:0] in_stride = promote ? y_stride_q : ds_rs2_i;
  wire [1:0] in_sew = promote ? y_sew_q : ds_sew_i;
  wire [1:0] in_eew = promote ? y_eew_q : ds_eew_i;
  wire [9:0] in_vl = promote ? y_vl_q : ds_vl_i;
  wire [8:0] in_vstart = promote ? y_vstart_q : ds_vstart_i;
  wire [RGV_ROB_W-1:0] in_rob = promote ? y_rob_q : ds_rob_i;
  wire [3:0] in_chk = promote ? y_chk_q : ds_chk_i;
  wire [RGV_NUNIT-1:0] in_prod = promote ? y_prod_q : ds_prod_i;

  wire in_indexed = (in_mop == RGV_MOP_INDEXED);
  wire [1:0] in_deew = in_indexed ? in_sew : in_eew;
  wire in_empty = (in_vl == 10'd0) || ({1'b0, in_vstart} >= in_vl);
  wire [JW_W-1:0] in_jstart = {3'd0, in_vstart} << in_deew;
  wire [JW_W-1:0] in_jend = {2'd0, in_vl} << in_deew;
  wire [JW_W-1:0] in_jlast = in_jend - 12'd1;
  wire [JW_W-1:0] in_istart = {3'd0, in_vstart} << in_eew;
  wire [JW_W-1:0] in_ilast = ({2'd0, in_vl} << in_eew) - 12'd1;
  wire [EL_W-1:0] in_vl_last = in_vl - 10'd1;

  // first beat of a younger load, formed from the dispatch bus
  wire ds_unit_load = (ds_op_i == RGV_LSU_LOAD) && (ds_mop_i == RGV_MOP_UNIT);
  wire ds_empty = (ds_vl_i == 10'd0) || ({1'b0, ds_vstart_i} >= ds_vl_i);
  wire [JW_W-1:0] ds_jstart = {3'd0, ds_vstart_i} << ds_eew_i;
  wire [31:0] ds_first = ds_scalar_i + {20'd0, ds_jstart};
  wire [JW_W-1:0] ds_first_jw = ds_jstart - {8'd0, ds_first[3:0]};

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
  reg [BEATS-1:0] beat_ok_q;  // beats answered OKAY while draining, one bit per beat
  reg fault_mis_q;
  reg [31:0] fault_addr_q;
  reg [JW_W-1:0] fault_jw_q;
  reg [EL_W-1:0] fault_elem_q;
  reg fault_single_q;
  reg trap_q;
  reg [31:0] tval_q;

  wire main_busy = (state_q != S_IDLE);
  wire busy = main_busy || y_valid_q;
  wire ds_take = ds_valid_i && !ex_busy_o;
  wire working = main_busy && (state_q != S_CPL);
  wire indexed_q = (mop_q == RGV_MOP_INDEXED);
  wire unit_q = (mop_q == RGV_MOP_UNIT);

  // OVERLAP
  // The next unit-stride load is taken once every read of a load has been formed, and that load
  // is neither resolving a fault nor taking an error answer. The generator then forms its reads.
  wire overlap_ok = (state_q == S_RUN) && !store_q && !y_valid_q && !agen_young_q && ag_done_i &&
                    !old_held_i && !rsp_err_i;
  wire take_young = ds_valid_i && overlap_ok && ds_unit_load;
  wire take_main = ds_take && !take_young;
  wire load_main = take_main || promote;
  wire launch = take_young && !ds_empty;

  wire run_like = (state_q == S_RUN) || (state_q == S_MISWAIT);
  wire take_err = run_like && rsp_err_i;
  wire young_drop = take_err && y_valid_q;

  wire oldest = (rob_q == rob_head_i);
  // Nothing is taken in the flush cycle, because the channel would hold it as a live
  // transaction of the next instruction.
  wire                run_main = !agen_young_q && (state_q == S_RUN) && !flush_i &&
                               (store_q ? (oldest && !st_err_now_i && !st_err_seen_i) : !st_owed_i);
  wire run_young = agen_young_q && !flush_i && !st_owed_i && !young_err_i && !young_drop;
  wire ag_run = run_main || run_young;
  wire store_offer;
  wire ag_take = ag_run && ag_valid_i &&
                 ((store_q && !agen_young_q) ? (st_free_i && !store_offer) : ld_free_i);
  wire ag_stop;
  reg rewind_due_q;  // store data reads restart at the failed beat once quiet
  wire [PTR_W-1:0] data_avail = !store_q ? 6'd32 : rewind_due_q ? 6'd0 : st_done_i;

  // COMPLETED ELEMENT GROUPS
  // Transactions touch groups in increasing order, so every group below the lowest one
  // the oldest transaction in flight can touch has all its data.
  reg [PEG_W-1:0] done_eg;
  always @* begin
    case (state_q)
      S_FAULT: done_eg = 8'd32;
      S_DRAIN, S_RETRY: done_eg = fault_jw_q[JW_W-1:4];
      default: done_eg = ld_oldest_valid_i ? ld_oldest_eg_i : agen_young_q ? 8'd32 : ag_pos_eg_i;
    endcase
  end

  wire [PTR_W-1:0] data_floor = ag_pos_eg_i[PEG_W-1] ? first_eg_q :
                                (ag_pos_eg_i[PTR_W-1:0] < first_eg_q) ? first_eg_q : ag_pos_eg_i[PTR_W-1:0];
  wire draining = (state_q == S_DRAIN) || (state_q == S_RETRY);
  wire data_block = draining || rewind_due_q;
  wire resolving = draining || (state_q == S_MISWAIT) || (state_q == S_FAULT) || ag_retrying_i;

  // A store that faults completes with its data reads still held for a stopped grant, and
  // the unit takes no new instruction until they are gone. A unit-stride load behind a load is
  // the only instruction it takes while it holds one.
  assign ex_busy_o = (busy || seq_pipe_busy_i) && !(overlap_ok && ds_unit_load);

  // FAULT RESOLUTION
  wire retry_go = (state_q == S_RETRY);
  wire rewind_go = rewind_due_q && data_quiet_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rewind_due_q <= 1'b0;
    else if (flush_i || load_main || rewind_go) rewind_due_q <= 1'b0;
    else if (retry_go && store_q) rewind_due_q <= 1'b1;
  end

  wire [PEG_W-1:0] fault_eg = fault_jw_q[JW_W-1:4];
  wire [PTR_W-1:0] retry_floor = fault_eg[PEG_W-1] ? first_eg_q :
                                 (fault_eg[PTR_W-1:0] < first_eg_q) ? first_eg_q : fault_eg[PTR_W-1:0];
  wire [JW_W-1:0] fault_j = {2'd0, fault_elem_q} << deew_q;
  wire [JW_W-1:0] fault_jlast = fault_j - 12'd1;
  wire [PTR_W-1:0] fault_wend = (fault_j == jstart_q) ? first_eg_q : (fault_jlast[9:4] + 6'd1);
  wire [31:0] elem_addr = base_q + ({22'd0, fault_elem_q} << deew_q);
  // The write pointer moves back one cycle after a suppressed write-back, so the
  // suppression itself also holds the load open.
  wire load_done = (w_free_i >= wend_q) && !w_lost_i;
  wire formed = ag_done_i || agen_young_q;
  wire finished = formed && path_empty_i && seq_quiet_i && (store_q || load_done);
  // A store with every write sent moves to the write tail in a cycle with no error response,
  // so that each response has exactly one owner. An OKAY answered in this cycle stays with
  // the main context, which needs nothing from it.
  wire handoff = (state_q == S_RUN) && store_q && ag_done_i && seq_quiet_i && !rewind_due_q &&
                 st_idle_i && st_queued_i && !st_err_now_i && !st_err_seen_i && !tail_busy_i && !flush_i;
  // The generator leaves its done state with the hand-off, so that the next instruction
  // does not see the end position before its own start.
  assign ag_stop = flush_i || ((state_q == S_CPL) && !agen_young_q) || handoff || young_drop;

  // Every beat answered OKAY while draining (and, for a load, whose data was kept) is marked
  // for the rest of the access, so none is sent again however far the next failed beat lies
  // behind it. Bit 0 is the beat that starts 16 bytes below register byte 0.
  wire [5:0] ok_beat = rsp_jw_i[9:4] + 6'd1;
  wire ok_mark = (state_q == S_DRAIN) && rsp_valid_i && !rsp_err_i && !rsp_single_i && rsp_kept_i;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_ok_q <= {BEATS{1'b0}};
    else if (load_main) beat_ok_q <= {BEATS{1'b0}};
    else if (ok_mark) beat_ok_q[ok_beat] <= 1'b1;
  end

  // the marks of the beats after the failed one, first in bit 0, for the retry
  wire [5:0] skip_shift = fault_jw_q[9:4] + 6'd2;
  wire [BEATS-1:0] skip_beats = beat_ok_q >> skip_shift;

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
    end else if (load_main) begin
      state_q <= in_empty ? S_CPL : S_RUN;
      // a younger load already reads on the generator unless it must read again
      start_q <= !in_empty && (!promote || y_restart_q);
      store_q <= in_store;
      mop_q <= in_mop;
      masked_q <= in_masked;
      vd_q <= in_vd;
      vs2_q <= in_vs2;
      base_q <= in_base;
      stride_q <= in_stride;
      deew_q <= in_deew;
      ieew_q <= in_eew;
      vl_q <= in_vl;
      vstart_q <= in_vstart;
      rob_q <= in_rob;
      chk_q <= in_chk;
      prod_q <= in_prod;
      jstart_q <= in_jstart;
      jlim_q <= in_jend;
      first_eg_q <= in_jstart[9:4];
      wend_q <= in_jlast[9:4] + 6'd1;
      dend_q <= in_jlast[9:4] + 6'd1;
      mk_end_q <= {1'b0, in_vl_last[8:7]} + 3'd1;
      ix_end_q <= in_ilast[9:4] + 6'd1;
      trap_q <= 1'b0;
    end else begin
      start_q <= 1'b0;

      case (state_q)
        S_RUN, S_MISWAIT: begin
          if (take_err) begin
            state_q <= S_DRAIN;
            fault_mis_q <= 1'b0;
            fault_addr_q <= rsp_addr_i;
            fault_jw_q <= rsp_jw_i;
            fault_elem_q <= rsp_elem_i;
            fault_single_q <= rsp_single_i;
          end else if ((state_q == S_RUN) && ag_mis_i && !agen_young_q) begin
            state_q <= S_MISWAIT;
            fault_mis_q <= 1'b1;
            fault_addr_q <= ag_addr_i;
            fault_jw_q <= ag_jw_i;
            fault_elem_q <= ag_elem_i;
            fault_single_q <= 1'b1;
          end else if (state_q == S_MISWAIT) begin
            if (path_empty_i) begin
              state_q <= S_FAULT;
              jlim_q  <= fault_j;
              wend_q  <= fault_wend;
            end
          end else if (handoff) begin
            state_q <= S_IDLE;
          end else if (finished) begin
            state_q <= S_CPL;
          end
        end
        S_DRAIN: begin
          // retries go out only behind the answers of a dropped younger load
          if (path_empty_i && !ld_stale_i) begin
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
          if (store_q || (seq_quiet_i && load_done)) begin
            state_q <= S_CPL;
            trap_q  <= 1'b1;
            tval_q  <= (unit_q && !fault_mis_q) ? elem_addr : fault_addr_q;
          end
        end
        // the write tail's completion goes first
        S_CPL: begin
          if (!main_hold) state_q <= S_IDLE;
        end
        default: ;
      endcase
    end
  end

  // LOAD OVERLAP
  rgv_lsu_overlap #(
      .JW_W (JW_W),
      .EL_W (EL_W),
      .PTR_W(PTR_W)
  ) u_overlap (
      .base_q(base_q),
      .clk_i(clk_i),
      .cpl_hold_i(cpl_hold_i),
      .deew_q(deew_q),
      .ds_chk_i(ds_chk_i),
      .ds_eew_i(ds_eew_i),
      .ds_masked_i(ds_masked_i),
      .ds_prod_i(ds_prod_i),
      .ds_rob_i(ds_rob_i),
      .ds_rs2_i(ds_rs2_i),
      .ds_scalar_i(ds_scalar_i),
      .ds_sew_i(ds_sew_i),
      .ds_vd_i(ds_vd_i),
      .ds_vl_i(ds_vl_i),
      .ds_vs2_i(ds_vs2_i),
      .ds_vstart_i(ds_vstart_i),
      .flush_i(flush_i),
      .formed(formed),
      .ieew_q(ieew_q),
      .in_base(in_base),
      .in_deew(in_deew),
      .in_eew(in_eew),
      .in_masked(in_masked),
      .in_mop(in_mop),
      .in_stride(in_stride),
      .in_vl(in_vl),
      .in_vstart(in_vstart),
      .last_grant_i(last_grant_i),
      .launch(launch),
      .ld_stale_i(ld_stale_i),
      .load_main(load_main),
      .main_busy(main_busy),
      .main_hold(main_hold),
      .masked_q(masked_q),
      .mop_q(mop_q),
      .old_done_i(old_done_i),
      .old_free_i(old_free_i),
      .old_held_i(old_held_i),
      .rob_q(rob_q),
      .rst_ni(rst_ni),
      .state_run(state_q == S_RUN),
      .state_cpl(state_q == S_CPL),
      .store_q(store_q),
      .stride_q(stride_q),
      .take_young(take_young),
      .vl_q(vl_q),
      .vstart_q(vstart_q),
      .young_drop(young_drop),
      .ag_base_q(ag_base_o),
      .ag_eew_q(ag_eew_o),
      .ag_ieew_q(ag_ieew_o),
      .ag_masked_q(ag_masked_o),
      .ag_mop_q(ag_mop_o),
      .ag_stride_q(ag_stride_o),
      .ag_vl_q(ag_vl_o),
      .ag_vstart_q(ag_vstart_o),
      .agen_young_q(agen_young_q),
      .bank_q(bank_q),
      .old_cpl(old_cpl),
      .ot_rob_q(ot_rob_q),
      .ot_stop(ot_stop),
      .promote(promote),
      .promote_early(promote_early),
      .y_base_q(y_base_q),
      .y_chk_q(y_chk_q),
      .y_eew_q(y_eew_q),
      .y_masked_q(y_masked_q),
      .y_prod_q(y_prod_q),
      .y_restart_q(y_restart_q),
      .y_rob_q(y_rob_q),
      .y_sew_q(y_sew_q),
      .y_stride_q(y_stride_q),
      .y_valid_q(y_valid_q),
      .y_vd_q(y_vd_q),
      .y_vl_q(y_vl_q),
      .y_vs2_q(y_vs2_q),
      .y_vstart_q(y_vstart_q)
  );


  wire [JW_W-1:0] y_jstart = {3'd0, y_vstart_q} << y_eew_q;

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

  // the older load completes without a fault
  assign cpl_valid_o = old_cpl || ((state_q == S_CPL) && !main_hold);
  assign cpl_rob_o = old_held_i ? ot_rob_q : rob_q;
  assign cpl_trap_o = !old_held_i && trap_q;
  assign cpl_data_o = cpl_trap_o ? tval_q : 32'd0;
  assign cpl_cause_o = cpl_trap_o ? cause : 5'd0;
  assign cpl_vstart_o = cpl_trap_o ? fault_elem_q[8:0] : 9'd0;

  // STOP POINT
  wire [JW_W-1:0] wfree_j = {2'd0, w_free_i, 4'd0};
  wire [JW_W-1:0] wfree_elem = wfree_j >> deew_q;
  wire [EL_W-1:0] load_stop = (wfree_elem[EL_W-1:0] < {1'b0, vstart_q}) ? {1'b0, vstart_q}
                                                                      : wfree_elem[EL_W-1:0];
  reg [EL_W-1:0] store_stop;
  always @* begin
    if (draining) store_stop = fault_elem_q;
    else if (st_head_valid_i) store_stop = st_head_elem_i;
    else store_stop = ag_elem_i;
  end
  // the older load's stop point while it has writes left
  wire old_stop = old_held_i && !old_done_i;
  assign stop_vstart_o = old_stop ? ot_stop[8:0] : store_q ? store_stop[8:0] : load_stop[8:0];
  // A store's stop point is final only once nothing it sent is unanswered and no access
  // fault is being resolved, so an earlier access fault wins over a register-file error.
  // A store with every write sent and answered has finished its writes and is not stopped.
  wire store_quiet = store_q && working && st_empty_i && !resolving && !ag_done_i;

  // A store that could send a write offers its stop point only every other cycle and sends
  // nothing in that cycle, so the trap never takes a stop point that a write has just passed.
  reg  offer_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offer_q <= 1'b0;
    else if (flush_i || load_main) offer_q <= 1'b0;
    else offer_q <= store_quiet && ag_sending_i && !offer_q;
  end

  assign store_offer  = store_quiet && (offer_q || !ag_sending_i);
  assign stop_valid_o = old_stop || (working && (!store_q || store_offer));
  assign stop_rob_o   = old_stop ? ot_rob_q : rob_q;

  // Byte offsets stay below 512 and groups below 32, so the
  // remaining bits of these values are never needed.
  wire unused_bits = &{
    1'b0,
    in_jlast[JW_W-1:10],
    in_jlast[3:0],
    in_istart[JW_W-1:10],
    in_istart[3:0],
    in_ilast[JW_W-1:10],
    in_ilast[3:0],
    in_vl_last[EL_W-1],
    in_vl_last[6:0],
    y_jstart[JW_W-1:10],
    y_jstart[3:0],
    fault_jlast[JW_W-1:10],
    skip_beats[BEATS-1],
    fault_jlast[3:0],
    wfree_elem[JW_W-1:EL_W],
    load_stop[EL_W-1],
    ot_stop[EL_W-1],
    store_stop[EL_W-1]
  };

  // OUTPUTS
  assign start_o = load_main;
  assign start_eg_o = in_jstart[9:4];
  assign start_mask_o = {1'b0, in_vstart[8:7]};
  assign start_index_o = in_istart[9:4];
  assign store_o = store_q;
  assign mop_o = mop_q;
  assign masked_o = masked_q;
  assign indexed_o = indexed_q;
  assign vd_o = vd_q;
  assign vs2_o = vs2_q;
  assign base_o = base_q;
  assign deew_o = deew_q;
  assign rob_o = rob_q;
  assign chk_o = chk_q;
  assign prod_o = prod_q;
  assign jstart_o = jstart_q;
  assign jlim_o = jlim_q;
  assign wend_o = wend_q;
  assign dend_o = dend_q;
  assign mask_end_o = mk_end_q;
  assign index_end_o = ix_end_q;
  assign ag_young_o = agen_young_q;
  assign launch_o = launch;
  assign launch_beat_o = {ds_first[31:4], 4'd0};
  assign launch_jw_o = ds_first_jw;
  assign bank_o = bank_q;
  assign take_bank_o = bank_q ^ agen_young_q;
  assign young_floor_o = y_jstart[9:4];
  assign young_drop_o = young_drop;
  assign old_cpl_o = old_cpl;
  assign promote_o = promote_early;
  assign ag_start_o = start_q;
  assign ag_stop_o = ag_stop;
  assign ag_run_o = ag_run;
  assign ag_take_o = ag_take;
  assign ag_retry_o = retry_go;
  assign handoff_o = handoff && !flush_i;
  assign retry_addr_o = fault_addr_q;
  assign retry_jw_o = fault_jw_q;
  assign skip_o = skip_beats[SKIP_W-1:0];
  assign data_avail_o = data_avail;
  assign ld_keep_o = (state_q == S_RUN) || (state_q == S_MISWAIT) || (state_q == S_DRAIN);
  assign ld_drain_o = (state_q == S_DRAIN);
  assign st_cancel_o = (state_q == S_DRAIN) || st_err_now_i || st_err_seen_i;
  assign fault_keep_o = take_err && store_q;
  assign working_o = working;
  assign fetching_o = working && (state_q != S_FAULT);
  assign data_block_o = data_block;
  assign done_eg_o = done_eg;
  assign data_floor_o = data_floor;
  assign rewind_o = rewind_go;
  assign rewind_eg_o = retry_floor;

endmodule
