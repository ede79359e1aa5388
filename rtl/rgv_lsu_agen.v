// Load-store address generator: unit-stride beats, strided, indexed and retried single elements.
`include "rgv_widths.vh"

module rgv_lsu_agen #(
    parameter integer PTR_W  = 6,   // element group pointer, 0 to 32;
    parameter integer MK_W   = 3,   // mask element groups, 0 to 4;
    parameter integer JW_W   = 12,  // signed register byte offset
    parameter integer EL_W   = 10,  // element index, 0 to 512
    parameter integer PEG_W  = 8,   // signed element group position
    parameter integer SKIP_W = 32   // beats after a failed one
) (
    input wire clk_i,
    input wire rst_ni,
    // instruction
    input wire [`RGV_MOP_W-1:0] mop_i,
    input wire masked_i,
    input wire [`RGV_EEW_W-1:0] eew_i,
    input wire [`RGV_EEW_W-1:0] ieew_i,
    input wire [`RGV_XLEN-1:0] base_i,
    input wire [`RGV_XLEN-1:0] stride_i,
    input wire [`RGV_VSTART_W-1:0] vstart_i,
    input wire [`RGV_VL_W-1:0] vl_i,
    // control
    input wire start_i,
    input wire launch_i,  // a younger unit-stride load starts at this beat
    input wire [31:0] launch_beat_i,
    input wire [JW_W-1:0] launch_jw_i,
    input wire stop_i,
    input wire run_i,
    input wire take_i,
    input wire retry_i,
    input wire [`RGV_XLEN-1:0] retry_addr_i,
    input wire [JW_W-1:0] retry_jw_i,
    input wire [SKIP_W-1:0] skip_i,  // beats after the retried one that were answered OKAY
    // operand buffers
    input wire [`RGV_VLEN-1:0] mask_i,
    input wire [MK_W-1:0] mask_avail_i,
    input wire [`RGV_VLEN-1:0] index_i,
    input wire [PTR_W-1:0] index_avail_i,
    input wire [PTR_W-1:0] data_avail_i,
    // candidate transaction
    output wire cand_valid_o,
    output wire [`RGV_XLEN-1:0] cand_addr_o,
    output wire [`RGV_AXI_SIZE_W-1:0] cand_size_o,
    output wire [JW_W-1:0] cand_jw_o,
    output wire [`RGV_EG_BYTES-1:0] cand_lanes_o,
    output wire [EL_W-1:0] cand_elem_o,
    output wire cand_single_o,
    output wire mis_o,
    // position
    output wire [PEG_W-1:0] pos_eg_o,
    output wire [PTR_W-1:0] pos_index_o,
    output wire retrying_o,
    output wire sending_o,  // a candidate can be taken in this state
    output wire done_o
);

  `include "rgv_defines.vh"

  localparam integer LANES = 16;

  localparam [2:0] A_IDLE = 3'd0;
  localparam [2:0] A_MUL = 3'd1;
  localparam [2:0] A_ADD = 3'd2;
  localparam [2:0] A_UNIT = 3'd3;
  localparam [2:0] A_ELEM = 3'd4;
  localparam [2:0] A_DONE = 3'd5;

  localparam [PEG_W-1:0] POS_END = 8'd32;

  reg         [     2:0] state_q;
  reg         [    31:0] prod_q;
  reg         [    31:0] beat_q;
  reg signed  [JW_W-1:0] ujw_q;  // register byte carried by lane 0 of the beat
  reg         [EL_W-1:0] elem_q;
  reg         [EL_W-1:0] elem_end_q;
  reg         [    31:0] ea_q;  // element address
  reg                    retry_q;
  reg         [    31:0] rbeat_q;
  reg signed  [JW_W-1:0] rjw_q;
  reg                    bmode_q;  // retry of unaligned elements, one byte per transaction
  reg         [JW_W-1:0] jb_q;  // register byte of the byte retry
  reg         [JW_W-1:0] jb_end_q;

  // SHARED
  wire                   unit = (mop_i == RGV_MOP_UNIT);
  wire                   indexed = (mop_i == RGV_MOP_INDEXED);
  wire        [     4:0] ebytes = 5'd1 << eew_i;
  wire        [     1:0] elow = ebytes[2:1] | {1'b0, ebytes[2]};  // ebytes - 1 in two bits
  wire        [JW_W-1:0] jstart = {{(JW_W - 9) {1'b0}}, vstart_i} << eew_i;
  wire        [JW_W-1:0] jend = {{(JW_W - EL_W) {1'b0}}, vl_i} << eew_i;
  wire        [JW_W-1:0] istart = {{(JW_W - 9) {1'b0}}, vstart_i} << ieew_i;
  wire        [JW_W-1:0] jlast = jend - 12'd1;
  wire        [EL_W-1:0] vl_last = vl_i - 10'd1;
  wire        [     5:0] last_eg = jlast[9:4];
  wire        [    31:0] stride_eff = unit ? {27'd0, ebytes} : stride_i;
  wire        [    31:0] start_addr = base_i + prod_q;

  // UNIT-STRIDE BEAT
  wire signed [JW_W-1:0] u_e0 = ujw_q >>> eew_i;  // element of lane 0
  wire                   u_neg = u_e0[JW_W-1];
  wire        [     1:0] u_q = u_neg ? 2'd0 : u_e0[8:7];
  wire        [     7:0] u_sh = u_neg ? {4'd0, u_e0[3:0]} : ({1'b0, u_e0[6:0]} + 8'd16);

  reg         [   127:0] u_mask_lo;
  reg         [   127:0] u_mask_hi;
  always @* begin
    case (u_q)
      2'd0: begin
        u_mask_lo = mask_i[127:0];
        u_mask_hi = mask_i[255:128];
      end
      2'd1: begin
        u_mask_lo = mask_i[255:128];
        u_mask_hi = mask_i[383:256];
      end
      2'd2: begin
        u_mask_lo = mask_i[383:256];
        u_mask_hi = mask_i[511:384];
      end
      default: begin
        u_mask_lo = mask_i[511:384];
        u_mask_hi = 128'd0;
      end
    endcase
  end

  wire        [    271:0] u_pair = {u_mask_hi, u_mask_lo, 16'd0};
  wire        [    271:0] u_pair_sh = u_pair >> u_sh;
  wire        [     16:0] u_window = u_pair_sh[16:0];
  wire signed [ JW_W-1:0] u_d0 = $signed(jstart) - ujw_q;
  wire signed [ JW_W-1:0] u_d1 = $signed(jend) - ujw_q;
  wire        [      1:0] u_sub = ujw_q[1:0] & elow;

  reg         [LANES-1:0] u_lanes;
  reg         [      4:0] u_rel;
  integer                 l;
  always @* begin
    u_rel = 5'd0;
    for (l = 0; l < LANES; l = l + 1) begin
      u_rel = ({3'd0, u_sub} + l[4:0]) >> eew_i;
      u_lanes[l] = ($signed(l[JW_W-1:0]) >= u_d0) && ($signed(l[JW_W-1:0]) < u_d1) &&
          (!masked_i || u_window[u_rel]);
    end
  end

  // the highest element of the beat decides which mask group must be loaded
  wire signed [JW_W-1:0] u_emax = u_e0 + 12'sd16;
  wire [JW_W-1:0] u_need_el = (u_emax < $signed({2'b00, vl_last})) ? u_emax : {2'b00, vl_last};
  wire u_mask_ok = !masked_i || ({1'b0, u_need_el[8:7]} < mask_avail_i);
  wire signed [JW_W-1:0] u_hi_j = ujw_q + 12'sd15;
  wire [5:0] u_hi_eg = u_hi_j[9:4];
  wire [5:0] u_need_eg = (u_hi_eg < last_eg) ? u_hi_eg : last_eg;
  wire u_data_ok = u_need_eg < data_avail_i;
  wire u_ready = u_mask_ok && u_data_ok;
  wire u_any = |u_lanes;
  reg [SKIP_W-1:0] skip_q;  // beats ahead answered OKAY, the next in bit 0
  wire u_skip = skip_q[0];
  wire u_last = ($signed(ujw_q + 12'sd16) >= $signed(jend));
  wire        [EL_W-1:0] u_elem = (u_neg || (u_e0[EL_W-1:0] < {1'b0, vstart_i})) ? {1'b0, vstart_i}
                                                                                : u_e0[EL_W-1:0];

  // SINGLE ELEMENT
  wire [JW_W-1:0] e_j = {{(JW_W - EL_W) {1'b0}}, elem_q} << eew_i;
  wire [JW_W-1:0] e_ij = {{(JW_W - EL_W) {1'b0}}, elem_q} << ieew_i;
  wire [4:0] e_ieg = e_ij[8:4];

  reg [127:0] e_index_eg;
  always @* begin
    case (e_ieg[1:0])
      2'd0: e_index_eg = index_i[127:0];
      2'd1: e_index_eg = index_i[255:128];
      2'd2: e_index_eg = index_i[383:256];
      default: e_index_eg = index_i[511:384];
    endcase
  end

  wire [127:0] e_index_sh = e_index_eg >> {e_ij[3:0], 3'b000};
  reg  [ 31:0] e_index;
  always @* begin
    case (ieew_i)
      RGV_SEW_8: e_index = {24'd0, e_index_sh[7:0]};
      RGV_SEW_16: e_index = {16'd0, e_index_sh[15:0]};
      default: e_index = e_index_sh[31:0];
    endcase
  end

  wire        [     31:0] e_addr = indexed ? base_i + e_index : ea_q;
  wire signed [      5:0] e_rel_retry = $signed(ea_q[5:0] - rbeat_q[5:0]);
  wire signed [      5:0] e_rel = retry_q ? e_rel_retry : $signed({2'b00, e_addr[3:0]});
  wire signed [      6:0] e_rel_wide = {e_rel[5], e_rel};
  wire signed [      6:0] e_rel_end = e_rel_wide + $signed({2'b00, ebytes});
  wire        [      3:0] b_lane = jb_q[3:0] - rjw_q[3:0];
  wire        [     31:0] e_axaddr = bmode_q ? {rbeat_q[31:4], b_lane} :
                                     (retry_q && e_rel_retry[5]) ? rbeat_q : e_addr;

  reg         [LANES-1:0] e_lanes;
  integer                 m;
  always @* begin
    for (m = 0; m < LANES; m = m + 1) begin
      e_lanes[m] = bmode_q ? (m[3:0] == b_lane) :
          (($signed(m[6:0]) >= e_rel_wide) && ($signed(m[6:0]) < e_rel_end));
    end
  end

  wire signed [JW_W-1:0] e_jw = bmode_q ? rjw_q : $signed(e_j) - {{(JW_W - 6) {e_rel[5]}}, e_rel};
  wire e_active = !masked_i || mask_i[elem_q[8:0]];
  wire e_mis = !retry_q && (|(e_addr[1:0] & elow));
  wire e_mask_ok = !masked_i || ({1'b0, elem_q[8:7]} < mask_avail_i);
  wire e_index_ok = !indexed || ({1'b0, e_ieg} < index_avail_i);
  // retried stores send the failed beat's own data
  wire e_data_ok = retry_q || (e_j[9:4] < data_avail_i);
  wire e_ready = e_mask_ok && e_index_ok && e_data_ok;
  wire [EL_W-1:0] e_next = elem_q + 10'd1;
  wire [JW_W-1:0] jb_next = jb_q + 12'd1;
  wire [JW_W-1:0] jb_next_el = jb_next >> eew_i;
  wire e_last = bmode_q ? (jb_next == jb_end_q) : (e_next == elem_end_q);

  // RETRY RANGE
  wire signed [JW_W-1:0] r_e0 = $signed(retry_jw_i) >>> eew_i;
  wire signed [JW_W-1:0] r_e1 = ($signed(retry_jw_i) + 12'sd15) >>> eew_i;
  wire [EL_W-1:0] r_first = (r_e0 < $signed(
      {3'b000, vstart_i}
  )) ? {1'b0, vstart_i} : r_e0[EL_W-1:0];
  wire [EL_W-1:0] r_e1_next = r_e1[EL_W-1:0] + 10'd1;
  wire [EL_W-1:0] r_end = (r_e1_next < vl_i) ? r_e1_next : vl_i;
  wire [JW_W-1:0] r_first_j = {{(JW_W - EL_W) {1'b0}}, r_first} << eew_i;
  // An element at an address that is not a multiple of its width is retried one byte at a
  // time over its bytes in the failed beat, so no retry reads or writes a byte outside it.
  wire r_bytes = |(base_i[1:0] & elow);
  wire signed [JW_W-1:0] r_jhi = $signed(retry_jw_i) + 12'sd16;
  wire [JW_W-1:0] r_jb = ($signed(retry_jw_i) < $signed(jstart)) ? jstart : retry_jw_i;
  wire [JW_W-1:0] r_jb_end = (r_jhi < $signed(jend)) ? r_jhi : jend;
  wire [JW_W-1:0] r_jb_el = r_jb >> eew_i;

  // Byte offsets stay below 512 and element groups below 32, so the top bits of these
  // intermediate values are never needed.
  wire unused_bits = &{
    1'b0,
    istart[JW_W-1:10],
    istart[3:0],
    jlast[JW_W-1:10],
    jlast[3:0],
    u_pair_sh[271:17],
    u_need_el[JW_W-1:9],
    u_need_el[6:0],
    u_hi_j[JW_W-1:10],
    u_hi_j[3:0],
    e_ij[JW_W-1:9],
    e_index_sh[127:32],
    r_e1[JW_W-1:EL_W],
    r_jb_el[JW_W-1:EL_W],
    jb_next_el[JW_W-1:EL_W],
    jb_q[JW_W-1:4]
  };

  // CANDIDATE
  wire in_unit = (state_q == A_UNIT);
  wire in_elem = (state_q == A_ELEM);
  assign cand_valid_o = (in_unit && !u_skip && u_ready && u_any) ||
                        (in_elem && e_ready && e_active && !e_mis);
  assign cand_addr_o = in_unit ? beat_q : e_axaddr;
  assign cand_size_o = in_unit ? 3'd4 : bmode_q ? 3'd0 : {1'b0, eew_i};
  assign cand_jw_o = in_unit ? ujw_q : e_jw;
  assign cand_lanes_o = in_unit ? u_lanes : e_lanes;
  assign cand_single_o = !in_unit;
  assign mis_o = in_elem && e_ready && e_active && e_mis;

  reg [EL_W-1:0] position_elem;
  always @* begin
    case (state_q)
      A_UNIT:  position_elem = u_elem;
      A_ELEM:  position_elem = elem_q;
      A_DONE:  position_elem = vl_i;
      default: position_elem = {1'b0, vstart_i};
    endcase
  end
  assign cand_elem_o = position_elem;

  // POSITION
  reg [PEG_W-1:0] pos_eg;
  reg [      5:0] pos_index;
  always @* begin
    case (state_q)
      A_UNIT:  pos_eg = ujw_q[JW_W-1:4];
      A_ELEM:  pos_eg = {2'b00, e_j[9:4]};
      A_DONE:  pos_eg = POS_END;
      default: pos_eg = {2'b00, jstart[9:4]};
    endcase
    case (state_q)
      A_ELEM:  pos_index = {1'b0, e_ieg};
      A_DONE:  pos_index = 6'd32;
      default: pos_index = istart[9:4];
    endcase
  end
  assign pos_eg_o = pos_eg;
  assign pos_index_o = pos_index;
  assign retrying_o = in_elem && retry_q;
  assign sending_o = in_unit || in_elem;
  assign done_o = (state_q == A_DONE);

  // ADVANCE
  wire u_adv = run_i && in_unit && (u_skip || (u_ready && (!u_any || take_i)));
  wire e_adv = run_i && in_elem && e_ready && (!e_active || (take_i && !e_mis));
  wire signed [JW_W-1:0] rjw_next = rjw_q + 12'sd16;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= A_IDLE;
      prod_q <= 32'd0;
      beat_q <= 32'd0;
      ujw_q <= {JW_W{1'b0}};
      elem_q <= {EL_W{1'b0}};
      elem_end_q <= {EL_W{1'b0}};
      ea_q <= 32'd0;
      retry_q <= 1'b0;
      rbeat_q <= 32'd0;
      rjw_q <= {JW_W{1'b0}};
      bmode_q <= 1'b0;
      jb_q <= {JW_W{1'b0}};
      jb_end_q <= {JW_W{1'b0}};
      skip_q <= {SKIP_W{1'b0}};
    end else if (stop_i) begin
      state_q <= A_IDLE;
      retry_q <= 1'b0;
      bmode_q <= 1'b0;
    end else if (start_i) begin
      state_q <= A_MUL;
      retry_q <= 1'b0;
      bmode_q <= 1'b0;
      skip_q  <= {SKIP_W{1'b0}};
    end else if (launch_i) begin
      // the fields of the launched load reach the inputs in the next cycle
      state_q <= A_UNIT;
      retry_q <= 1'b0;
      bmode_q <= 1'b0;
      skip_q  <= {SKIP_W{1'b0}};
      beat_q  <= launch_beat_i;
      ujw_q   <= launch_jw_i;
    end else if (retry_i) begin
      state_q <= A_ELEM;
      retry_q <= 1'b1;
      bmode_q <= r_bytes;
      elem_q <= r_bytes ? r_jb_el[EL_W-1:0] : r_first;
      elem_end_q <= r_end;
      jb_q <= r_jb;
      jb_end_q <= r_jb_end;
      skip_q <= skip_i;
      ea_q <= base_i + {{(32 - JW_W) {1'b0}}, r_first_j};
      rbeat_q <= retry_addr_i;
      rjw_q <= retry_jw_i;
    end else begin
      case (state_q)
        A_MUL: begin
          prod_q  <= {23'd0, vstart_i} * stride_eff;
          state_q <= A_ADD;
        end
        A_ADD: begin
          beat_q <= {start_addr[31:4], 4'd0};
          ujw_q <= $signed(jstart) - $signed({8'd0, start_addr[3:0]});
          ea_q <= start_addr;
          elem_q <= {1'b0, vstart_i};
          elem_end_q <= vl_i;
          state_q <= unit ? A_UNIT : A_ELEM;
        end
        A_UNIT: begin
          if (u_adv) begin
            beat_q <= beat_q + 32'd16;
            ujw_q  <= ujw_q + 12'sd16;
            skip_q <= skip_q >> 1;
            if (u_last) state_q <= A_DONE;
          end
        end
        A_ELEM: begin
          if (e_adv) begin
            elem_q <= bmode_q ? jb_next_el[EL_W-1:0] : e_next;
            jb_q   <= jb_next;
            ea_q   <= ea_q + (retry_q ? {27'd0, ebytes} : stride_i);
            if (e_last) begin
              retry_q <= 1'b0;
              bmode_q <= 1'b0;
              if (!retry_q) state_q <= A_DONE;
              else begin
                beat_q  <= rbeat_q + 32'd16;
                ujw_q   <= rjw_next;
                state_q <= (rjw_next >= $signed(jend)) ? A_DONE : A_UNIT;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

endmodule
