// Load-store micro-op sequencer: mask, index, store-data and load write-back micro-ops through RD and EX.
`include "rgv_widths.vh"

module rgv_lsu_seq #(
    parameter integer SLOT_W = 3,   // buffer slot;
    parameter integer MK_W   = 3,   // mask element groups, 0 to 4;
    parameter integer PEG_W  = 8,   // signed element group position;
    parameter integer JW_W   = 12,  // signed register byte offset
    parameter integer PTR_W  = 6    // element group pointer, 0 to 32
) (
    input wire clk_i,
    input wire rst_ni,
    // instruction
    input wire start_i,
    input wire [PTR_W-1:0] start_eg_i,  // first data element group
    input wire [MK_W-1:0] start_mask_i,  // first v0 element group
    input wire [PTR_W-1:0] start_index_i,  // first index element group
    input wire store_i,
    input wire masked_i,
    input wire indexed_i,
    input wire [`RGV_REG_W-1:0] vd_i,
    input wire [`RGV_REG_W-1:0] vs2_i,
    input wire [`RGV_EEW_W-1:0] eew_i,
    input wire [JW_W-1:0] jstart_i,
    input wire [JW_W-1:0] jlim_i,
    input wire [PTR_W-1:0] wend_i,
    input wire [PTR_W-1:0] dend_i,
    input wire [MK_W-1:0] mask_end_i,
    input wire [PTR_W-1:0] index_end_i,
    input wire [`RGV_CHK_W-1:0] chk_i,
    input wire [`RGV_ROB_W-1:0] rob_i,
    input wire [`RGV_NUNIT-1:0] prod_i,
    // progress of the instruction
    input wire working_i,  // holds an instruction that has not completed
    input wire fetching_i,  // operand reads are still useful
    input wire data_block_i,  // store data reads wait for a fault retry
    input wire [PEG_W-1:0] done_eg_i,  // load groups below this have all their data
    input wire [PTR_W-1:0] data_floor_i,  // lowest store group still needed
    input wire [PTR_W-1:0] pos_index_i,  // index group the address generator uses
    input wire rewind_i,  // store retry: data reads restart at rewind_eg_i
    input wire [PTR_W-1:0] rewind_eg_i,
    // micro-op request and grant
    output wire gr_req_o,
    output wire [`RGV_NRD-1:0] gr_rd_en_o,
    output wire [`RGV_RD_ADDRS_W-1:0] gr_rd_addr_o,
    output wire [`RGV_NRD-1:0] gr_rd_chk_o,
    output wire gr_wr_en_o,
    output wire [`RGV_EGA_W-1:0] gr_wr_addr_o,
    output wire [`RGV_ROB_W-1:0] gr_rob_o,
    output wire [`RGV_NUNIT-1:0] gr_prod_o,
    input wire gr_gnt_i,
    // replay and flush
    input wire rp_kill_i,
    input wire rp_squash_i,
    input wire rp_wbkill_i,  // the write-back in WB was suppressed for an uncorrectable old word
    input wire flush_i,
    // operands and buffers
    input wire [`RGV_OPNDS_W-1:0] ex_opd_i,
    output wire [`RGV_VLEN-1:0] mask_o,
    output wire [MK_W-1:0] mask_done_o,
    output wire [`RGV_VLEN-1:0] index_o,
    output wire [PTR_W-1:0] index_done_o,
    output wire [PTR_W-1:0] data_done_o,
    output wire fill_o,
    output wire [SLOT_W-1:0] fill_slot_o,
    output wire [SLOT_W-1:0] load_slot_o,
    input wire [`RGV_EG_W-1:0] load_data_i,
    // write-back
    output wire [`RGV_EG_W-1:0] wb_data_o,
    output wire [`RGV_EG_W-1:0] wb_bmask_o,
    // status
    output wire [PTR_W-1:0] write_free_o,
    output wire quiet_o,  // no micro-op requested or in RD or EX
    output wire pipe_busy_o,  // a held request or a micro-op in RD or EX
    output wire data_quiet_o,  // no store data micro-op requested or in RD or EX
    output wire write_lost_o,  // the write-back in WB is being suppressed
    // older load handing over to a younger one
    input wire promote_i,  // the older load, granted its last write in the previous cycle, leaves
    output wire last_grant_o,
    output wire old_held_o,
    output wire old_done_o,  // every write of the older load has passed write-back
    output wire [PTR_W-1:0] old_free_o,
    input wire old_cpl_i,
    output wire load_old_o  // the write micro-op in EX reads the older load's buffer bank
);

  `include "rgv_defines.vh"

  localparam integer MASK_W = 512;

  localparam [1:0] K_WRITE = 2'd0;
  localparam [1:0] K_MASK = 2'd1;
  localparam [1:0] K_INDEX = 2'd2;
  localparam [1:0] K_DATA = 2'd3;

  localparam [PTR_W-1:0] LDBUF_EGS = 6'd8;
  localparam [PTR_W-1:0] STBUF_EGS = 6'd8;
  localparam [PTR_W:0] IXBUF_EGS = 7'd4;

  // no micro-op reads vs1, and store data goes straight to the store buffer
  wire unused_inputs = &{
    1'b0,
    ex_opd_i[RGV_SLOT_VS1*RGV_EG_W+:RGV_EG_W],
    ex_opd_i[RGV_SLOT_VD*RGV_EG_W+:RGV_EG_W],
    chk_i[RGV_CHK_VS1]
  };

  // POINTERS
  reg [PTR_W-1:0] w_issue_q;
  reg [PTR_W-1:0] w_free_q;
  reg [2:0] mk_issue_q;
  reg [2:0] mk_done_q;
  reg [PTR_W-1:0] ix_issue_q;
  reg [PTR_W-1:0] ix_done_q;
  reg [PTR_W-1:0] st_issue_q;
  reg [PTR_W-1:0] st_done_q;

  // OPERAND BUFFERS
  reg [MASK_W-1:0] mask_q;
  reg [MASK_W-1:0] index_q;

  // OLDER LOAD
  // Once an older load has been granted its last write micro-op, the younger load takes the
  // sources. The older's micro-ops still in RD, EX or write-back keep its own pointers, and one
  // that is lost is granted again before the younger requests anything.
  reg ot_valid_q;
  reg ot_frozen_q;
  reg [PTR_W-1:0] ot_issue_q;
  reg [PTR_W-1:0] ot_free_q;
  reg [PTR_W-1:0] ot_end_q;
  reg [RGV_REG_W-1:0] ot_vd_q;
  reg [RGV_ROB_W-1:0] ot_rob_q;
  reg [RGV_NUNIT-1:0] ot_prod_q;
  reg [JW_W-1:0] ot_jstart_q;
  reg [JW_W-1:0] ot_jlim_q;
  reg [RGV_EEW_W-1:0] ot_eew_q;
  reg ot_masked_q;
  wire ot_want = ot_valid_q && !ot_frozen_q && (ot_issue_q < ot_end_q);

  // MICRO-OP SOURCES
  reg frozen_q;  // a write-back was suppressed: the stop point stays there until the flush
  wire want_write = working_i && !store_i && !frozen_q && !ot_want && (w_issue_q < wend_i) && ($signed(
      {2'b00, w_issue_q}
  ) < $signed(
      done_eg_i
  )) && (w_issue_q < w_free_q + LDBUF_EGS);
  wire want_mask = fetching_i && masked_i && !ot_want && (mk_issue_q < mask_end_i);
  wire want_index = fetching_i && indexed_i && !ot_want && (ix_issue_q < index_end_i) &&
                    ({1'b0, ix_issue_q} < {1'b0, pos_index_i} + IXBUF_EGS);
  wire want_data = fetching_i && store_i && !data_block_i && (st_issue_q < dend_i) &&
                   (st_issue_q < data_floor_i + STBUF_EGS);

  // A refused request is held with its kind, so the arbiter sees a stable micro-op.
  reg hold_q;
  reg hold_old_q;
  reg [1:0] hold_kind_q;
  reg [1:0] kind;
  wire req_old = hold_q ? hold_old_q : ot_want;
  always @* begin
    if (hold_q) kind = hold_kind_q;
    else if (ot_want || want_write) kind = K_WRITE;
    else if (want_mask) kind = K_MASK;
    else if (want_index) kind = K_INDEX;
    else kind = K_DATA;
  end
  wire req = hold_q || ot_want || want_write || want_mask || want_index || want_data;

  // REQUEST
  wire [RGV_EGA_W-1:0] vd_base = {vd_i, 2'b00};
  wire [RGV_EGA_W-1:0] write_addr = req_old ? ({ot_vd_q, 2'b00} + {2'b00, ot_issue_q[4:0]}) :
                                                 (vd_base + {2'b00, w_issue_q[4:0]});
  wire [RGV_EGA_W-1:0] mask_addr = {5'd0, mk_issue_q[1:0]};
  wire [RGV_EGA_W-1:0] index_addr = {vs2_i, 2'b00} + {2'b00, ix_issue_q[4:0]};
  wire [RGV_EGA_W-1:0] data_addr = vd_base + {2'b00, st_issue_q[4:0]};

  reg [2:0] req_rd_en;
  reg [2:0] req_rd_chk;
  reg [RGV_EGA_W-1:0] req_addr0;
  reg [RGV_EGA_W-1:0] req_addr2;
  always @* begin
    req_rd_en  = 3'b000;
    req_rd_chk = 3'b000;
    req_addr0  = {RGV_EGA_W{1'b0}};
    req_addr2  = {RGV_EGA_W{1'b0}};
    case (kind)
      K_MASK: begin
        req_rd_en  = 3'b001;
        req_rd_chk = {2'b00, chk_i[RGV_CHK_V0]};
        req_addr0  = mask_addr;
      end
      K_INDEX: begin
        req_rd_en  = 3'b001;
        req_rd_chk = {2'b00, chk_i[RGV_CHK_VS2]};
        req_addr0  = index_addr;
      end
      K_DATA: begin
        req_rd_en  = 3'b100;
        req_rd_chk = {chk_i[RGV_CHK_VD], 2'b00};
        req_addr2  = data_addr;
      end
      default: ;
    endcase
  end

  assign gr_req_o = req;
  assign gr_rd_en_o = req ? req_rd_en : 3'b000;
  assign gr_rd_addr_o = {req_addr2, {RGV_EGA_W{1'b0}}, req_addr0};
  assign gr_rd_chk_o = req ? req_rd_chk : 3'b000;
  assign gr_wr_en_o = req && (kind == K_WRITE);
  assign gr_wr_addr_o = (kind == K_WRITE) ? write_addr : {RGV_EGA_W{1'b0}};
  assign gr_rob_o = req_old ? ot_rob_q : rob_i;
  assign gr_prod_o = req_old ? ot_prod_q : prod_i;

  // READ AND EXECUTE STAGES
  reg          rd_valid_q;
  reg          rd_old_q;
  reg          ex_old_q;
  reg  [  1:0] rd_kind_q;
  reg  [  4:0] rd_ptr_q;
  reg          ex_valid_q;
  reg  [  1:0] ex_kind_q;
  reg  [  4:0] ex_ptr_q;
  reg  [127:0] ex_bmask_q;

  // A lost micro-op in RD or EX rewinds every source to its oldest micro-op that has not
  // taken effect, and the younger micro-op in RD goes with it.
  wire         loss = (rd_valid_q && rp_squash_i) || (ex_valid_q && rp_kill_i);
  wire         grant = req && gr_gnt_i && !loss && !flush_i;
  wire         ex_go = ex_valid_q && !rp_kill_i && !flush_i;
  wire         go_write = ex_go && (ex_kind_q == K_WRITE);
  wire         go_mask = ex_go && (ex_kind_q == K_MASK);
  wire         go_index = ex_go && (ex_kind_q == K_INDEX);
  wire         go_data = ex_go && (ex_kind_q == K_DATA);
  wire         go_old = go_write && ex_old_q;
  wire         go_cur = go_write && !ex_old_q;

  reg  [  4:0] grant_ptr;
  always @* begin
    case (kind)
      K_WRITE: grant_ptr = req_old ? ot_issue_q[4:0] : w_issue_q[4:0];
      K_MASK:  grant_ptr = {3'd0, mk_issue_q[1:0]};
      K_INDEX: grant_ptr = ix_issue_q[4:0];
      default: grant_ptr = st_issue_q[4:0];
    endcase
  end

  // write-back byte mask of a load group: active elements below the limit
  wire        [     JW_W-1:0] rd_jstart = rd_old_q ? ot_jstart_q : jstart_i;
  wire        [     JW_W-1:0] rd_jlim = rd_old_q ? ot_jlim_q : jlim_i;
  wire        [RGV_EEW_W-1:0] rd_eew = rd_old_q ? ot_eew_q : eew_i;
  wire                        rd_masked = rd_old_q ? ot_masked_q : masked_i;
  wire        [     JW_W-1:0] rd_j0 = {3'd0, rd_ptr_q, 4'd0};
  wire signed [     JW_W-1:0] rd_d0 = $signed(rd_jstart) - $signed(rd_j0);
  wire signed [     JW_W-1:0] rd_d1 = $signed(rd_jlim) - $signed(rd_j0);
  wire        [     JW_W-1:0] rd_e0 = rd_j0 >> rd_eew;
  wire        [  MASK_W+15:0] mask_pad = {16'd0, mask_q};
  wire        [  MASK_W+15:0] mask_sh = mask_pad >> {rd_e0[8:2], 2'b00};
  wire        [         15:0] rd_slice = mask_sh[15:0];
  reg         [        127:0] rd_bmask;
  reg         [          3:0] rd_rel;
  integer                     b;
  always @* begin
    rd_rel = 4'd0;
    for (b = 0; b < RGV_EG_BYTES; b = b + 1) begin
      rd_rel = b[3:0] >> rd_eew;
      rd_bmask[b*8+:8] = {8{($signed(b[JW_W-1:0]) >= rd_d0) && ($signed(b[JW_W-1:0]) < rd_d1) &&
                            (!rd_masked || rd_slice[rd_rel])}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_old_q <= 1'b0;
      hold_kind_q <= K_WRITE;
      rd_valid_q <= 1'b0;
      rd_old_q <= 1'b0;
      ex_old_q <= 1'b0;
      rd_kind_q <= K_WRITE;
      rd_ptr_q <= 5'd0;
      ex_valid_q <= 1'b0;
      ex_kind_q <= K_WRITE;
      ex_ptr_q <= 5'd0;
      ex_bmask_q <= 128'd0;
    end else begin
      hold_q <= req && !gr_gnt_i && !loss && !flush_i;
      hold_old_q <= req_old;
      hold_kind_q <= kind;
      rd_valid_q <= grant;
      // every micro-op in flight at the hand-over is the older load's
      if (grant) begin
        rd_kind_q <= kind;
        rd_ptr_q  <= grant_ptr;
        rd_old_q  <= req_old || promote_i;
      end
      ex_valid_q <= rd_valid_q && !loss && !flush_i;
      if (rd_valid_q) begin
        ex_kind_q  <= rd_kind_q;
        ex_ptr_q   <= rd_ptr_q;
        ex_bmask_q <= rd_bmask;
        ex_old_q   <= rd_old_q || promote_i;
      end
    end
  end

  // WRITE-BACK STAGE
  // A suppressed write-back counts as unwritten, so the load's stop point goes back to it.
  reg        wb_valid_q;
  reg        wb_old_q;
  reg  [4:0] wb_ptr_q;
  wire       wb_killed = wb_valid_q && !wb_old_q && rp_wbkill_i && !frozen_q;
  wire       wb_old_killed = wb_valid_q && wb_old_q && rp_wbkill_i;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_old_q   <= 1'b0;
      wb_ptr_q   <= 5'd0;
      frozen_q   <= 1'b0;
    end else begin
      wb_valid_q <= go_write;
      if (go_write) begin
        wb_ptr_q <= ex_ptr_q;
        wb_old_q <= ex_old_q || promote_i;
      end
      if (flush_i || start_i) frozen_q <= 1'b0;
      else if (wb_killed) frozen_q <= 1'b1;
    end
  end

  // older load pointers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ot_valid_q  <= 1'b0;
      ot_frozen_q <= 1'b0;
      ot_issue_q  <= {PTR_W{1'b0}};
      ot_free_q   <= {PTR_W{1'b0}};
      ot_end_q    <= {PTR_W{1'b0}};
      ot_vd_q     <= {RGV_REG_W{1'b0}};
      ot_rob_q    <= {RGV_ROB_W{1'b0}};
      ot_prod_q   <= {RGV_NUNIT{1'b0}};
      ot_jstart_q <= {JW_W{1'b0}};
      ot_jlim_q   <= {JW_W{1'b0}};
      ot_eew_q    <= {RGV_EEW_W{1'b0}};
      ot_masked_q <= 1'b0;
    end else if (flush_i) begin
      ot_valid_q <= 1'b0;
    end else if (promote_i) begin
      ot_valid_q  <= 1'b1;
      ot_frozen_q <= wb_killed;
      ot_issue_q  <= loss ? (w_free_q + {5'd0, go_cur}) : wend_i;
      ot_free_q   <= wb_killed ? {1'b0, wb_ptr_q} : (w_free_q + {5'd0, go_cur && !frozen_q});
      ot_end_q    <= wend_i;
      ot_vd_q     <= vd_i;
      ot_rob_q    <= rob_i;
      ot_prod_q   <= prod_i;
      ot_jstart_q <= jstart_i;
      ot_jlim_q   <= jlim_i;
      ot_eew_q    <= eew_i;
      ot_masked_q <= masked_i;
    end else if (ot_valid_q) begin
      if (old_cpl_i) ot_valid_q <= 1'b0;
      if (wb_old_killed) begin
        ot_frozen_q <= 1'b1;
        ot_free_q   <= {1'b0, wb_ptr_q};
      end else if (go_old && !ot_frozen_q) begin
        ot_free_q <= ot_free_q + 6'd1;
      end
      if (loss) ot_issue_q <= ot_free_q + {5'd0, go_old};
      else if (grant && req_old) ot_issue_q <= ot_issue_q + 6'd1;
    end
  end

  // POINTER UPDATES
  // Issue pointers move on a grant and done pointers when the micro-op leaves EX.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_issue_q  <= {PTR_W{1'b0}};
      w_free_q   <= {PTR_W{1'b0}};
      mk_issue_q <= 3'd0;
      mk_done_q  <= 3'd0;
      ix_issue_q <= {PTR_W{1'b0}};
      ix_done_q  <= {PTR_W{1'b0}};
      st_issue_q <= {PTR_W{1'b0}};
      st_done_q  <= {PTR_W{1'b0}};
    end else if (flush_i) begin
      // the next start sets every pointer
    end else if (start_i) begin
      w_issue_q  <= start_eg_i;
      w_free_q   <= start_eg_i;
      mk_issue_q <= start_mask_i;
      mk_done_q  <= start_mask_i;
      ix_issue_q <= start_index_i;
      ix_done_q  <= start_index_i;
      st_issue_q <= start_eg_i;
      st_done_q  <= start_eg_i;
    end else begin
      if (wb_killed) w_free_q <= {1'b0, wb_ptr_q};
      else if (go_cur && !frozen_q) w_free_q <= w_free_q + 6'd1;
      if (go_mask) mk_done_q <= mk_done_q + 3'd1;
      if (go_index) ix_done_q <= ix_done_q + 6'd1;
      if (go_data) st_done_q <= st_done_q + 6'd1;
      if (loss) begin
        w_issue_q  <= w_free_q + {5'd0, go_cur};
        mk_issue_q <= mk_done_q + {2'd0, go_mask};
        ix_issue_q <= ix_done_q + {5'd0, go_index};
        st_issue_q <= st_done_q + {5'd0, go_data};
      end else if (grant) begin
        case (kind)
          K_WRITE: if (!req_old) w_issue_q <= w_issue_q + 6'd1;
          K_MASK:  mk_issue_q <= mk_issue_q + 3'd1;
          K_INDEX: ix_issue_q <= ix_issue_q + 6'd1;
          default: st_issue_q <= st_issue_q + 6'd1;
        endcase
      end
      // A store retry starts with no data micro-op in flight, so nothing above is lost.
      if (rewind_i) begin
        st_issue_q <= rewind_eg_i;
        st_done_q  <= rewind_eg_i;
      end
    end
  end

  // BUFFER UPDATES IN EX
  always @(posedge clk_i) begin
    if (go_mask)
      mask_q[ex_ptr_q[1:0]*RGV_EG_W+:RGV_EG_W] <= ex_opd_i[RGV_SLOT_VS2*RGV_EG_W+:RGV_EG_W];
    if (go_index)
      index_q[ex_ptr_q[1:0]*RGV_EG_W+:RGV_EG_W] <= ex_opd_i[RGV_SLOT_VS2*RGV_EG_W+:RGV_EG_W];
  end

  assign mask_o = mask_q;
  assign mask_done_o = mk_done_q;
  assign index_o = index_q;
  assign index_done_o = ix_done_q;
  assign data_done_o = st_done_q;
  assign fill_o = go_data;
  assign fill_slot_o = ex_ptr_q[2:0];
  assign load_slot_o = ex_ptr_q[2:0];

  // WRITE-BACK
  reg [127:0] wb_data_q;
  reg [127:0] wb_bmask_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_bmask_q <= 128'd0;
    else wb_bmask_q <= go_write ? ex_bmask_q : 128'd0;
  end
  always @(posedge clk_i) begin
    if (go_write) wb_data_q <= load_data_i & ex_bmask_q;
  end
  assign wb_data_o = wb_data_q;
  assign wb_bmask_o = wb_bmask_q;

  // STATUS
  assign write_free_o = w_free_q;
  assign write_lost_o = wb_killed;
  assign quiet_o = !req && !rd_valid_q && !ex_valid_q;
  assign pipe_busy_o = hold_q || rd_valid_q || ex_valid_q;
  assign last_grant_o = grant && (kind == K_WRITE) && !req_old && (w_issue_q + 6'd1 == wend_i);
  assign old_held_o = ot_valid_q;
  assign old_done_o = ot_valid_q && !ot_frozen_q && (ot_free_q == ot_end_q) && !(wb_valid_q && wb_old_q);
  assign old_free_o = ot_free_q;
  assign load_old_o = ex_old_q;
  assign data_quiet_o = !(rd_valid_q && (rd_kind_q == K_DATA)) &&
                        !(ex_valid_q && (ex_kind_q == K_DATA)) && !(hold_q && (hold_kind_q == K_DATA));

  // Groups stay below 32 and slots below 8, so the top bits are never needed.
  wire unused_bits = &{1'b0, ex_ptr_q[4:3], rd_e0[JW_W-1:9], rd_e0[1:0], mask_sh[MASK_W+15:16]};

endmodule
