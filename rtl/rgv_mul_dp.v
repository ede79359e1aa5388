// Three-stage multiply datapath for one element group: partial products, product sum, result select.
`include "rgv_widths.vh"

module rgv_mul_dp (
    input  wire                     clk_i,
    // EX1 operands and controls
    input  wire [    `RGV_EG_W-1:0] ex1_vs2_i,
    input  wire [    `RGV_EG_W-1:0] ex1_vs1_i,
    input  wire [    `RGV_EG_W-1:0] ex1_vd_i,
    input  wire [    `RGV_XLEN-1:0] ex1_scalar_i,
    input  wire                     ex1_vx_i,
    input  wire [   `RGV_SEW_W-1:0] ex1_sew_i,
    input  wire                     ex1_wide_i,
    input  wire                     ex1_half_i,
    input  wire                     ex1_a_signed_i,
    input  wire                     ex1_b_signed_i,
    input  wire                     ex1_high_i,
    input  wire                     ex1_acc_i,
    input  wire                     ex1_sub_i,
    input  wire                     ex1_smul_i,
    input  wire [  `RGV_VXRM_W-1:0] ex1_vxrm_i,
    // EX3 result
    output wire [    `RGV_EG_W-1:0] ex3_result_o,
    output wire [`RGV_EG_BYTES-1:0] ex3_sat_o
);

  `include "rgv_defines.vh"

  localparam integer LANES = RGV_LANES;
  localparam integer LW = RGV_LANE_W;
  localparam integer HW = RGV_LANE_W / 2;
  localparam integer PP_IN_W = HW + 1;  // signed 17-bit factor
  localparam integer PROD_W = 2 * LW;  // lane product word
  localparam integer SPLIT = 9;  // low bits of the b factor, taken unsigned
  localparam integer LOW_W = PP_IN_W + SPLIT;  // a times the low bits of b
  localparam integer HIGH_W = PP_IN_W + PP_IN_W - SPLIT;  // a times the upper bits of b

  // STAGE CONTROLS
  reg [1:0] ex2_sew_q;
  reg       ex2_high_q;
  reg       ex2_acc_q;
  reg       ex2_sub_q;
  reg       ex2_smul_q;
  reg       ex2_wide_q;
  reg [1:0] ex2_vxrm_q;
  reg [1:0] ex3_sew_q;
  reg       ex3_high_q;
  reg       ex3_acc_q;
  reg       ex3_sub_q;
  reg       ex3_smul_q;
  reg       ex3_wide_q;
  reg [1:0] ex3_vxrm_q;

  always @(posedge clk_i) begin
    ex2_sew_q  <= ex1_sew_i;
    ex2_high_q <= ex1_high_i;
    ex2_acc_q  <= ex1_acc_i;
    ex2_sub_q  <= ex1_sub_i;
    ex2_smul_q <= ex1_smul_i;
    ex2_wide_q <= ex1_wide_i;
    ex2_vxrm_q <= ex1_vxrm_i;
    ex3_sew_q  <= ex2_sew_q;
    ex3_high_q <= ex2_high_q;
    ex3_acc_q  <= ex2_acc_q;
    ex3_sub_q  <= ex2_sub_q;
    ex3_smul_q <= ex2_smul_q;
    ex3_wide_q <= ex2_wide_q;
    ex3_vxrm_q <= ex2_vxrm_q;
  end

  // accumulator rides along to EX3
  reg [127:0] ex2_vd_q;
  reg [127:0] ex3_vd_q;

  always @(posedge clk_i) begin
    ex2_vd_q <= ex1_vd_i;
    ex3_vd_q <= ex2_vd_q;
  end

  wire [127:0] ex1_b_src = ex1_vx_i ? {LANES{ex1_scalar_i}} : ex1_vs1_i;

  // Rounding increment of vsmul from the bits below the result.
  function automatic round_bit;
    input [RGV_VXRM_W-1:0] vxrm;
    input lsb;
    input half;
    input sticky;
    begin
      case (vxrm)
        RGV_VXRM_RNU: round_bit = half;
        RGV_VXRM_RNE: round_bit = half & (sticky | lsb);
        RGV_VXRM_RDN: round_bit = 1'b0;
        default: round_bit = ~lsb & (half | sticky);
      endcase
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      // EX1 OPERAND SELECT
      // A widening micro-op takes 16 bits per lane from the chosen half of the source EG.
      wire [LW-1:0] a_word;
      wire [LW-1:0] b_word;
      wire [HW-1:0] a_wide = ex1_half_i ? ex1_vs2_i[64+HW*lane+:HW] : ex1_vs2_i[HW*lane+:HW];
      wire [HW-1:0] b_wide = ex1_half_i ? ex1_b_src[64+HW*lane+:HW] : ex1_b_src[HW*lane+:HW];

      assign a_word = ex1_wide_i ? {{HW{1'b0}}, a_wide} : ex1_vs2_i[LW*lane+:LW];
      assign b_word = ex1_wide_i ? {{HW{1'b0}}, b_wide} : ex1_b_src[LW*lane+:LW];

      reg [PP_IN_W-1:0] a0;
      reg [PP_IN_W-1:0] b0;
      reg [PP_IN_W-1:0] a1;
      reg [PP_IN_W-1:0] b1;
      reg [PP_IN_W-1:0] a2;
      reg [PP_IN_W-1:0] b2;
      reg [PP_IN_W-1:0] a3;
      reg [PP_IN_W-1:0] b3;

      // factors per SEW: four bytes, two halves, or the four 16-bit cross terms of 32x32
      always @(*) begin
        case (ex1_sew_i)
          RGV_SEW_8: begin
            a0 = {{9{ex1_a_signed_i & a_word[7]}}, a_word[7:0]};
            b0 = {{9{ex1_b_signed_i & b_word[7]}}, b_word[7:0]};
            a1 = {{9{ex1_a_signed_i & a_word[15]}}, a_word[15:8]};
            b1 = {{9{ex1_b_signed_i & b_word[15]}}, b_word[15:8]};
            a2 = {{9{ex1_a_signed_i & a_word[23]}}, a_word[23:16]};
            b2 = {{9{ex1_b_signed_i & b_word[23]}}, b_word[23:16]};
            a3 = {{9{ex1_a_signed_i & a_word[31]}}, a_word[31:24]};
            b3 = {{9{ex1_b_signed_i & b_word[31]}}, b_word[31:24]};
          end
          RGV_SEW_16: begin
            a0 = {ex1_a_signed_i & a_word[15], a_word[15:0]};
            b0 = {ex1_b_signed_i & b_word[15], b_word[15:0]};
            a1 = {PP_IN_W{1'b0}};
            b1 = {PP_IN_W{1'b0}};
            a2 = {PP_IN_W{1'b0}};
            b2 = {PP_IN_W{1'b0}};
            a3 = {ex1_a_signed_i & a_word[31], a_word[31:16]};
            b3 = {ex1_b_signed_i & b_word[31], b_word[31:16]};
          end
          default: begin
            a0 = {1'b0, a_word[15:0]};
            b0 = {1'b0, b_word[15:0]};
            a1 = {1'b0, a_word[15:0]};
            b1 = {ex1_b_signed_i & b_word[31], b_word[31:16]};
            a2 = {ex1_a_signed_i & a_word[31], a_word[31:16]};
            b2 = {1'b0, b_word[15:0]};
            a3 = {ex1_a_signed_i & a_word[31], a_word[31:16]};
            b3 = {ex1_b_signed_i & b_word[31], b_word[31:16]};
          end
        endcase
      end

      // EX1 PARTIAL PRODUCTS
      // Each 17x17 product is built as two shorter ones, by the low nine bits of b (as an
      // unsigned factor) and by its signed upper eight, and the two are added in EX2.
      reg [ LOW_W-1:0] ex2_lo0_q;
      reg [ LOW_W-1:0] ex2_lo1_q;
      reg [ LOW_W-1:0] ex2_lo2_q;
      reg [ LOW_W-1:0] ex2_lo3_q;
      reg [HIGH_W-1:0] ex2_hi0_q;
      reg [HIGH_W-1:0] ex2_hi1_q;
      reg [HIGH_W-1:0] ex2_hi2_q;
      reg [HIGH_W-1:0] ex2_hi3_q;

      always @(posedge clk_i) begin
        ex2_lo0_q <= $signed(a0) * $signed({1'b0, b0[SPLIT-1:0]});
        ex2_lo1_q <= $signed(a1) * $signed({1'b0, b1[SPLIT-1:0]});
        ex2_lo2_q <= $signed(a2) * $signed({1'b0, b2[SPLIT-1:0]});
        ex2_lo3_q <= $signed(a3) * $signed({1'b0, b3[SPLIT-1:0]});
        ex2_hi0_q <= $signed(a0) * $signed(b0[PP_IN_W-1:SPLIT]);
        ex2_hi1_q <= $signed(a1) * $signed(b1[PP_IN_W-1:SPLIT]);
        ex2_hi2_q <= $signed(a2) * $signed(b2[PP_IN_W-1:SPLIT]);
        ex2_hi3_q <= $signed(a3) * $signed(b3[PP_IN_W-1:SPLIT]);
      end

      // EX2 PRODUCT SUM
      // Element k of width SEW gets its 2*SEW product at bits 2*SEW*k of the lane product word.
      // Every width has its own sum, so no carry crosses an element and the width selects
      // after the adders.
      wire [PROD_W-1:0] lo0 = {{(PROD_W - LOW_W) {ex2_lo0_q[LOW_W-1]}}, ex2_lo0_q};
      wire [PROD_W-1:0] lo1 = {{(PROD_W - LOW_W) {ex2_lo1_q[LOW_W-1]}}, ex2_lo1_q};
      wire [PROD_W-1:0] lo2 = {{(PROD_W - LOW_W) {ex2_lo2_q[LOW_W-1]}}, ex2_lo2_q};
      wire [PROD_W-1:0] lo3 = {{(PROD_W - LOW_W) {ex2_lo3_q[LOW_W-1]}}, ex2_lo3_q};
      wire [PROD_W-1:0] hi0 = {
        {(PROD_W - HIGH_W - SPLIT) {ex2_hi0_q[HIGH_W-1]}}, ex2_hi0_q, {SPLIT{1'b0}}
      };
      wire [PROD_W-1:0] hi1 = {
        {(PROD_W - HIGH_W - SPLIT) {ex2_hi1_q[HIGH_W-1]}}, ex2_hi1_q, {SPLIT{1'b0}}
      };
      wire [PROD_W-1:0] hi2 = {
        {(PROD_W - HIGH_W - SPLIT) {ex2_hi2_q[HIGH_W-1]}}, ex2_hi2_q, {SPLIT{1'b0}}
      };
      wire [PROD_W-1:0] hi3 = {
        {(PROD_W - HIGH_W - SPLIT) {ex2_hi3_q[HIGH_W-1]}}, ex2_hi3_q, {SPLIT{1'b0}}
      };

      wire [15:0] prod8_0 = lo0[15:0] + hi0[15:0];
      wire [15:0] prod8_1 = lo1[15:0] + hi1[15:0];
      wire [15:0] prod8_2 = lo2[15:0] + hi2[15:0];
      wire [15:0] prod8_3 = lo3[15:0] + hi3[15:0];
      wire [LW-1:0] prod16_0 = lo0[LW-1:0] + hi0[LW-1:0];
      wire [LW-1:0] prod16_3 = lo3[LW-1:0] + hi3[LW-1:0];
      wire [PROD_W-1:0] prod32 = lo0 + hi0 + ((lo3 + hi3) << LW) + ((lo1 + hi1 + lo2 + hi2) << HW);

      wire [PROD_W-1:0] prod_sum = (ex2_sew_q == RGV_SEW_8) ?
          {prod8_3, prod8_2, prod8_1, prod8_0} :
          (ex2_sew_q == RGV_SEW_16) ? {prod16_3, prod16_0} : prod32;

      reg [PROD_W-1:0] ex3_prod_q;

      always @(posedge clk_i) begin
        ex3_prod_q <= prod_sum;
      end

      // EX3 HIGH AND LOW HALVES
      wire [PROD_W-1:0] p = ex3_prod_q;
      reg  [    LW-1:0] low_word;
      reg  [    LW-1:0] high_word;

      always @(*) begin
        case (ex3_sew_q)
          RGV_SEW_8: begin
            low_word  = {p[55:48], p[39:32], p[23:16], p[7:0]};
            high_word = {p[63:56], p[47:40], p[31:24], p[15:8]};
          end
          RGV_SEW_16: begin
            low_word  = {p[47:32], p[15:0]};
            high_word = {p[63:48], p[31:16]};
          end
          default: begin
            low_word  = p[31:0];
            high_word = p[63:32];
          end
        endcase
      end

      // EX3 ACCUMULATE
      // One adder with a spacer bit between bytes: the spacer kills the carry at an element
      // boundary (and injects the carry-in of a subtract) or passes it inside an element.
      wire [LW-1:0] acc_word = ex3_vd_q[LW*lane+:LW];
      wire [LW-1:0] addend = ex3_sub_q ? ~low_word : low_word;
      wire [   2:0] boundary;

      assign boundary[0] = (ex3_sew_q == RGV_SEW_8);
      assign boundary[1] = (ex3_sew_q != RGV_SEW_32);
      assign boundary[2] = (ex3_sew_q == RGV_SEW_8);

      wire [34:0] spaced_x;
      wire [34:0] spaced_y;
      // The spacer bits of the sum are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [34:0] spaced_sum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign spaced_x = {
        acc_word[31:24],
        ~boundary[2] | ex3_sub_q,
        acc_word[23:16],
        ~boundary[1] | ex3_sub_q,
        acc_word[15:8],
        ~boundary[0] | ex3_sub_q,
        acc_word[7:0]
      };
      assign spaced_y = {
        addend[31:24],
        boundary[2] & ex3_sub_q,
        addend[23:16],
        boundary[1] & ex3_sub_q,
        addend[15:8],
        boundary[0] & ex3_sub_q,
        addend[7:0]
      };
      assign spaced_sum = spaced_x + spaced_y + {34'd0, ex3_sub_q};

      wire [LW-1:0] acc_result = {
        spaced_sum[34:27], spaced_sum[25:18], spaced_sum[16:9], spaced_sum[7:0]
      };

      // EX3 VSMUL
      // Only (-2^(SEW-1))^2 overflows, and the rounding increment never carries past the sign.
      wire [LW-1:0] smul8;
      wire [3:0] sat8;
      wire [LW-1:0] smul16;
      wire [1:0] sat16;
      wire [LW-1:0] smul32;
      wire sat32;

      genvar element;
      for (element = 0; element < 4; element = element + 1) begin : g_smul8
        wire [15:0] v = p[16*element+:16];
        wire [8:0] shifted = v[15:7];
        wire [8:0] rounded = shifted + {8'd0, round_bit(ex3_vxrm_q, v[7], v[6], |v[5:0])};
        wire overflow = rounded[8] ^ rounded[7];
        assign sat8[element] = overflow;
        assign smul8[8*element+:8] = overflow ? {rounded[8], {7{~rounded[8]}}} : rounded[7:0];
      end

      for (element = 0; element < 2; element = element + 1) begin : g_smul16
        wire [31:0] v = p[32*element+:32];
        wire [16:0] shifted = v[31:15];
        wire [16:0] rounded = shifted + {16'd0, round_bit(ex3_vxrm_q, v[15], v[14], |v[13:0])};
        wire overflow = rounded[16] ^ rounded[15];
        assign sat16[element] = overflow;
        assign smul16[16*element+:16] = overflow ? {rounded[16], {15{~rounded[16]}}} : rounded[15:0];
      end

      wire [32:0] shifted32 = p[63:31];
      wire [32:0] rounded32 = shifted32 + {32'd0, round_bit(ex3_vxrm_q, p[31], p[30], |p[29:0])};
      assign sat32  = rounded32[32] ^ rounded32[31];
      assign smul32 = sat32 ? {rounded32[32], {31{~rounded32[32]}}} : rounded32[31:0];

      reg [LW-1:0] smul_word;
      reg [   3:0] sat_bytes;

      always @(*) begin
        case (ex3_sew_q)
          RGV_SEW_8: begin
            smul_word = smul8;
            sat_bytes = sat8;
          end
          RGV_SEW_16: begin
            smul_word = smul16;
            sat_bytes = {sat16[1], sat16[1], sat16[0], sat16[0]};
          end
          default: begin
            smul_word = smul32;
            sat_bytes = {4{sat32}};
          end
        endcase
      end

      // EX3 RESULT SELECT
      reg [LW-1:0] result_word;

      always @(*) begin
        if (ex3_smul_q) result_word = smul_word;
        else if (ex3_acc_q) result_word = acc_result;
        else if (ex3_wide_q) result_word = p[31:0];
        else if (ex3_high_q) result_word = high_word;
        else result_word = low_word;
      end

      assign ex3_result_o[LW*lane+:LW] = result_word;
      assign ex3_sat_o[4*lane+:4] = ex3_smul_q ? sat_bytes : 4'b0000;
    end
  endgenerate

endmodule
