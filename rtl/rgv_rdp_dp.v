// Reduction and permute datapath: element selection, slide shifter and reduction tree.
`include "rgv_widths.vh"

module rgv_rdp_dp (
    input  wire                     clk_i,
    input  wire                     rst_ni,
    // execute stage
    input  wire                     ex_red_i,
    input  wire [`RGV_RDP_FN_W-1:0] ex_fn_i,
    input  wire [   `RGV_SEW_W-1:0] ex_sew_i,
    input  wire                     ex_widen_i,
    input  wire [   `RGV_GEG_W-1:0] ex_eg_i,
    input  wire [  `RGV_EIDX_W-1:0] ex_lb_i,
    input  wire [  `RGV_ECNT_W-1:0] ex_ub_i,
    input  wire                     ex_masked_i,
    input  wire [  `RGV_ECNT_W-1:0] ex_shift_i,
    input  wire                     ex_zero_lo_i,
    input  wire                     ex_zero_hi_i,
    input  wire [    `RGV_EG_W-1:0] ex_mask_i,
    input  wire [    `RGV_EG_W-1:0] ex_lo_i,
    input  wire [    `RGV_EG_W-1:0] ex_hi_i,
    output wire [    `RGV_EG_W-1:0] ex_slide_data_o,
    output wire [    `RGV_EG_W-1:0] ex_slide_bmask_o,
    output wire [    `RGV_ELEN-1:0] ex_vs1_o,
    output wire [    `RGV_ELEN-1:0] ex_elem_o,
    // reduction tree
    input  wire [    `RGV_ELEN-1:0] acc_i,
    output wire                     tree_head_o,
    output wire                     acc_en_o,
    output wire [    `RGV_ELEN-1:0] acc_o
);

  `include "rgv_defines.vh"

  localparam integer EG_W = RGV_EG_W;
  localparam integer EG_BYTES = RGV_EG_BYTES;
  localparam integer LANES = RGV_LANES;
  localparam integer LANE_W = RGV_LANE_W;
  localparam integer HALF_W = 16;
  localparam integer BYTE_W = 8;
  localparam integer NELEM = 16;  // elements of an element group at SEW 8
  localparam integer MOFF_W = 7;  // bit offset into the mask buffer

  // reduction function bits
  localparam integer FN_SIGNED = 0;
  localparam integer FN_MAX = 1;
  localparam integer FN_SUM = 2;

  // FUNCTIONS
  function [HALF_W-1:0] red_half;
    input [RGV_RDP_FN_W-1:0] fn;
    input [HALF_W-1:0] a;
    input [HALF_W-1:0] b;
    reg less;
    begin
      less = fn[FN_SIGNED] ? ($signed(a) < $signed(b)) : (a < b);
      if (fn[FN_SUM]) red_half = a + b;
      else if (fn[FN_MAX]) red_half = less ? b : a;
      else red_half = less ? a : b;
    end
  endfunction

  function [LANE_W-1:0] red_word;
    input [RGV_RDP_FN_W-1:0] fn;
    input [LANE_W-1:0] a;
    input [LANE_W-1:0] b;
    reg less;
    begin
      less = fn[FN_SIGNED] ? ($signed(a) < $signed(b)) : (a < b);
      if (fn[FN_SUM]) red_word = a + b;
      else if (fn[FN_MAX]) red_word = less ? b : a;
      else red_word = less ? a : b;
    end
  endfunction

  function [HALF_W-1:0] ext_byte;
    input sign;
    input [BYTE_W-1:0] value;
    begin
      ext_byte = {{BYTE_W{sign & value[BYTE_W-1]}}, value};
    end
  endfunction

  function [LANE_W-1:0] ext_half;
    input sign;
    input [HALF_W-1:0] value;
    begin
      ext_half = {{HALF_W{sign & value[HALF_W-1]}}, value};
    end
  endfunction

  // ACTIVE ELEMENTS
  reg [MOFF_W-1:0] mask_off;

  always @* begin
    case (ex_sew_i)
      RGV_SEW_8: mask_off = {ex_eg_i[2:0], 4'd0};
      RGV_SEW_16: mask_off = {ex_eg_i[3:0], 3'd0};
      default: mask_off = {ex_eg_i[4:0], 2'd0};
    endcase
  end

  wire [EG_W+NELEM-1:0] mask_padded = {{NELEM{1'b0}}, ex_mask_i};
  wire [NELEM-1:0] mask_window = mask_padded[{1'b0, mask_off}+:NELEM];
  wire [NELEM-1:0] active;
  wire [EG_BYTES-1:0] byte_en;

  genvar elem;
  generate
    for (elem = 0; elem < NELEM; elem = elem + 1) begin : g_elem
      localparam [4:0] INDEX = elem;
      assign active[elem] = ({1'b0, ex_lb_i} <= INDEX) & (INDEX < ex_ub_i) &
          (~ex_masked_i | mask_window[elem]);
    end
  endgenerate

  genvar bytes;
  generate
    for (bytes = 0; bytes < EG_BYTES; bytes = bytes + 1) begin : g_byte
      assign byte_en[bytes] = (ex_sew_i == RGV_SEW_8) ? active[bytes] :
          (ex_sew_i == RGV_SEW_16) ? active[bytes/2] : active[bytes/4];
      assign ex_slide_bmask_o[bytes*BYTE_W+:BYTE_W] = {BYTE_W{byte_en[bytes]}};
    end
  endgenerate

  // SLIDE SHIFTER
  wire [2*EG_W-1:0] slide_pair = {
    ex_zero_hi_i ? {EG_W{1'b0}} : ex_hi_i, ex_zero_lo_i ? {EG_W{1'b0}} : ex_lo_i
  };
  // A shift of 16 bytes selects the upper group whole, so the part-select
  // below never reaches past the pair.
  assign ex_slide_data_o = ex_shift_i[4] ? slide_pair[EG_W+:EG_W] :
      slide_pair[{1'b0, ex_shift_i[3:0], 3'd0}+:EG_W];

  // ELEMENT 0 OF VS1 AND VS2
  wire              vs1_sign = ex_fn_i[FN_SIGNED];
  wire [       1:0] vs1_eew = ex_sew_i + {1'b0, ex_widen_i};

  wire [LANE_W-1:0] vs1_byte = ext_half(vs1_sign, ext_byte(vs1_sign, ex_hi_i[7:0]));
  wire [LANE_W-1:0] vs1_half = ext_half(vs1_sign, ex_hi_i[15:0]);
  assign ex_vs1_o = (vs1_eew == RGV_SEW_8) ? vs1_byte :
      (vs1_eew == RGV_SEW_16) ? vs1_half : ex_hi_i[31:0];

  wire [LANE_W-1:0] vs2_byte = ext_half(1'b1, ext_byte(1'b1, ex_lo_i[7:0]));
  wire [LANE_W-1:0] vs2_half = ext_half(1'b1, ex_lo_i[15:0]);
  assign ex_elem_o = (ex_sew_i == RGV_SEW_8) ? vs2_byte :
      (ex_sew_i == RGV_SEW_16) ? vs2_half : ex_lo_i[31:0];

  // IDENTITY FOR INACTIVE ELEMENTS
  // Inactive elements take the identity of the function at SEW, so that every
  // tree level can treat all sixteen, eight or four elements alike.
  wire [EG_W-1:0] red_in;

  generate
    for (bytes = 0; bytes < EG_BYTES; bytes = bytes + 1) begin : g_ident
      wire top = (ex_sew_i == RGV_SEW_8) | ((ex_sew_i == RGV_SEW_16) & (bytes % 2 == 1)) |
          ((ex_sew_i != RGV_SEW_8) & (ex_sew_i != RGV_SEW_16) & (bytes % 4 == 3));
      wire signed_top = ex_fn_i[FN_SIGNED] & top;
      wire [BYTE_W-1:0] identity = ex_fn_i[FN_SUM] ? 8'h00 :
          ex_fn_i[FN_MAX] ? (signed_top ? 8'h80 : 8'h00) : (signed_top ? 8'h7f : 8'hff);
      assign red_in[bytes*BYTE_W+:BYTE_W] = byte_en[bytes] ? ex_lo_i[bytes*BYTE_W+:BYTE_W] : identity;
    end
  endgenerate

  // TREE LEVEL 1, BYTES TO HALFWORDS (EX)
  wire [EG_W-1:0] level1;
  wire            sign_ex = ex_fn_i[FN_SIGNED];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_level1
      wire [LANE_W-1:0] word = red_in[lane*LANE_W+:LANE_W];
      wire [HALF_W-1:0] low = red_half(
          ex_fn_i, ext_byte(sign_ex, word[7:0]), ext_byte(sign_ex, word[15:8])
      );
      wire [HALF_W-1:0] high = red_half(
          ex_fn_i, ext_byte(sign_ex, word[23:16]), ext_byte(sign_ex, word[31:24])
      );
      assign level1[lane*LANE_W+:LANE_W] = (ex_sew_i == RGV_SEW_8) ? {high, low} : word;
    end
  endgenerate

  reg            t1_valid_q;
  reg [     2:0] t1_fn_q;
  reg [     1:0] t1_sew_q;
  reg [EG_W-1:0] t1_data_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_fn_q <= 3'd0;
      t1_sew_q <= RGV_SEW_8;
    end else begin
      t1_valid_q <= ex_red_i;
      if (ex_red_i) begin
        t1_fn_q  <= ex_fn_i;
        t1_sew_q <= ex_sew_i;
      end
    end
  end

  always @(posedge clk_i) begin
    if (ex_red_i) t1_data_q <= level1;
  end

  // TREE LEVEL 2, HALFWORDS TO LANES
  wire [EG_W-1:0] level2;
  wire            sign_t1 = t1_fn_q[FN_SIGNED];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_level2
      wire [LANE_W-1:0] word = t1_data_q[lane*LANE_W+:LANE_W];
      wire [LANE_W-1:0] pair = red_word(
          t1_fn_q, ext_half(sign_t1, word[15:0]), ext_half(sign_t1, word[31:16])
      );
      assign level2[lane*LANE_W+:LANE_W] = (t1_sew_q == RGV_SEW_8) | (t1_sew_q == RGV_SEW_16) ?
          pair : word;
    end
  endgenerate

  reg            t2_valid_q;
  reg [     2:0] t2_fn_q;
  reg [EG_W-1:0] t2_data_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t2_fn_q <= 3'd0;
    end else begin
      t2_valid_q <= t1_valid_q;
      if (t1_valid_q) t2_fn_q <= t1_fn_q;
    end
  end

  always @(posedge clk_i) begin
    if (t1_valid_q) t2_data_q <= level2;
  end

  // TREE LEVEL 3, FOUR LANES TO TWO
  wire [2*LANE_W-1:0] level3 = {
    red_word(t2_fn_q, t2_data_q[2*LANE_W+:LANE_W], t2_data_q[3*LANE_W+:LANE_W]),
    red_word(t2_fn_q, t2_data_q[0+:LANE_W], t2_data_q[LANE_W+:LANE_W])
  };

  reg t3_valid_q;
  reg [2:0] t3_fn_q;
  reg [2*LANE_W-1:0] t3_data_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
      t3_fn_q <= 3'd0;
    end else begin
      t3_valid_q <= t2_valid_q;
      if (t2_valid_q) t3_fn_q <= t2_fn_q;
    end
  end

  always @(posedge clk_i) begin
    if (t2_valid_q) t3_data_q <= level3;
  end

  // TREE LEVEL 4, TWO LANES TO ONE
  wire [LANE_W-1:0] level4 = red_word(t3_fn_q, t3_data_q[0+:LANE_W], t3_data_q[LANE_W+:LANE_W]);

  reg               t4_valid_q;
  reg  [       2:0] t4_fn_q;
  reg  [LANE_W-1:0] t4_data_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_valid_q <= 1'b0;
      t4_fn_q <= 3'd0;
    end else begin
      t4_valid_q <= t3_valid_q;
      if (t3_valid_q) t4_fn_q <= t3_fn_q;
    end
  end

  always @(posedge clk_i) begin
    if (t3_valid_q) t4_data_q <= level4;
  end

  // ACCUMULATE
  assign tree_head_o = t1_valid_q;
  assign acc_en_o = t4_valid_q;
  assign acc_o = red_word(t4_fn_q, acc_i, t4_data_q);

endmodule
