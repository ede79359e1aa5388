// ALU execute datapath for one 128-bit element group, with its controls decoded in RD.
`include "rgv_widths.vh"

module rgv_alu_dp (
    input wire clk_i,
    input wire rst_ni,
    // read stage
    input wire rd_load_i,  // the micro-op in RD moves to EX
    input wire [`RGV_OP_W-1:0] rd_op_i,
    input wire [`RGV_SEW_W-1:0] rd_sew_i,
    input wire rd_vv_i,  // second operand is vs1, else the scalar
    input wire rd_wide_vs2_i,
    input wire rd_half_i,  // narrow source half (widening), result half (narrowing)
    input wire [`RGV_VXRM_W-1:0] rd_vxrm_i,
    input wire [`RGV_XLEN-1:0] rd_scalar_i,
    // execute stage
    input wire [`RGV_EG_BYTES-1:0] sel_i,  // per element: merge takes the second operand
    input wire [`RGV_EG_W-1:0] vs2_i,
    input wire [`RGV_EG_W-1:0] vs1_i,
    output wire [`RGV_EG_W-1:0] res_o,
    output reg [`RGV_EG_W/2-1:0] narrow_o,
    output wire [`RGV_EG_BYTES-1:0] cmp_o,  // per byte, valid at element top bytes
    output wire [`RGV_EG_BYTES-1:0] sat_o
);

  `include "rgv_defines.vh"

  localparam integer EG_BYTES = 16;
  localparam integer HALF_W = 64;

  // ELEMENT GEOMETRY HELPERS
  // Flags sit at the top byte of each element.
  function automatic [EG_BYTES-1:0] spread_top(input [EG_BYTES-1:0] flag, input s8, input s16,
                                               input s32);
    integer k;
    begin
      for (k = 0; k < EG_BYTES; k = k + 1) begin
        spread_top[k] = (s8 & flag[k]) | (s16 & flag[k|1]) | (s32 & flag[k|3]);
      end
    end
  endfunction

  function automatic [EG_BYTES-1:0] gather_top(input [EG_BYTES-1:0] flag, input s8, input s16,
                                               input s32);
    integer j;
    begin
      gather_top = {EG_BYTES{1'b0}};
      for (j = 0; j < EG_BYTES; j = j + 1) begin
        gather_top[j] = s8 & flag[j];
        if (j < 8) gather_top[j] = gather_top[j] | (s16 & flag[2*j+1]);
        if (j < 4) gather_top[j] = gather_top[j] | (s32 & flag[4*j+3]);
      end
    end
  endfunction

  function automatic [EG_BYTES-1:0] expand_elem(input [EG_BYTES-1:0] flag, input s8, input s16,
                                                input s32);
    integer k;
    begin
      for (k = 0; k < EG_BYTES; k = k + 1) begin
        expand_elem[k] = (s8 & flag[k]) | (s16 & flag[k/2]) | (s32 & flag[k/4]);
      end
    end
  endfunction

  // s8 extends bytes to halfwords, s16 halfwords to words; both low gives zero
  function automatic [127:0] extend_half(input [HALF_W-1:0] half, input s8, input s16, input sgn);
    integer j;
    begin
      for (j = 0; j < 8; j = j + 1) begin
        extend_half[16*j+:16] = {{8{s8 & sgn & half[8*j+7]}}, {8{s8}} & half[8*j+:8]};
      end
      for (j = 0; j < 4; j = j + 1) begin
        extend_half[32*j+:32] = extend_half[32*j+:32] |
            {{16{s16 & sgn & half[16*j+15]}}, {16{s16}} & half[16*j+:16]};
      end
    end
  endfunction

  // guard bit, sticky bits below it, and lsb of the kept part
  function automatic round_up(input [3:0] mode, input guard, input sticky, input lsb);
    begin
      round_up = (mode[RGV_VXRM_RNU] & guard) | (mode[RGV_VXRM_RNE] & guard & (sticky | lsb)) |
          (mode[RGV_VXRM_ROD] & ~lsb & (guard | sticky));
    end
  endfunction

  // DECODE
  wire rd_widen = (rd_op_i == RGV_ALU_WADDU) || (rd_op_i == RGV_ALU_WADD) ||
                  (rd_op_i == RGV_ALU_WSUBU) || (rd_op_i == RGV_ALU_WSUB);
  wire rd_narrow = (rd_op_i == RGV_ALU_NSRL) || (rd_op_i == RGV_ALU_NSRA) ||
                   (rd_op_i == RGV_ALU_NCLIPU) || (rd_op_i == RGV_ALU_NCLIP);
  wire rd_cmp = rd_op_i[5];
  wire rd_minmax = (rd_op_i == RGV_ALU_MINU) || (rd_op_i == RGV_ALU_MIN) ||
                   (rd_op_i == RGV_ALU_MAXU) || (rd_op_i == RGV_ALU_MAX);
  wire rd_swap = (rd_op_i == RGV_ALU_RSUB);
  wire rd_sub = (rd_op_i == RGV_ALU_SUB) || rd_swap || (rd_op_i == RGV_ALU_SSUBU) ||
                (rd_op_i == RGV_ALU_SSUB) || (rd_op_i == RGV_ALU_ASUBU) ||
                (rd_op_i == RGV_ALU_ASUB) || (rd_op_i == RGV_ALU_WSUBU) ||
                (rd_op_i == RGV_ALU_WSUB) || rd_minmax || rd_cmp;
  wire rd_signed = (rd_op_i == RGV_ALU_SADD) || (rd_op_i == RGV_ALU_SSUB) ||
                   (rd_op_i == RGV_ALU_AADD) || (rd_op_i == RGV_ALU_ASUB) ||
                   (rd_op_i == RGV_ALU_MIN) || (rd_op_i == RGV_ALU_MAX) ||
                   (rd_op_i == RGV_ALU_MSLT) || (rd_op_i == RGV_ALU_MSLE) ||
                   (rd_op_i == RGV_ALU_MSGT);
  wire rd_wide_signed = (rd_op_i == RGV_ALU_WADD) || (rd_op_i == RGV_ALU_WSUB);
  wire rd_sat = (rd_op_i == RGV_ALU_SADDU) || (rd_op_i == RGV_ALU_SADD) ||
                (rd_op_i == RGV_ALU_SSUBU) || (rd_op_i == RGV_ALU_SSUB);
  wire rd_avg = (rd_op_i == RGV_ALU_AADDU) || (rd_op_i == RGV_ALU_AADD) ||
                (rd_op_i == RGV_ALU_ASUBU) || (rd_op_i == RGV_ALU_ASUB);
  wire rd_shift = (rd_op_i == RGV_ALU_SLL) || (rd_op_i == RGV_ALU_SRL) || (rd_op_i == RGV_ALU_SRA);
  wire rd_sum = !(rd_shift || rd_minmax || rd_sat || rd_avg || (rd_op_i == RGV_ALU_AND) ||
                  (rd_op_i == RGV_ALU_OR) || (rd_op_i == RGV_ALU_XOR) ||
                  (rd_op_i == RGV_ALU_MERGE));
  wire rd_ext_x = rd_widen && !rd_wide_vs2_i;
  wire rd_ext_y = rd_widen || rd_narrow;
  wire rd_sew8 = (rd_sew_i == RGV_SEW_8);
  wire [1:0] rd_esew = rd_ext_y ? rd_sew_i + 2'd1 : rd_sew_i;
  wire rd_less_le = (rd_op_i == RGV_ALU_MSLEU) || (rd_op_i == RGV_ALU_MSLE);
  wire rd_less_lt = (rd_op_i == RGV_ALU_MSLTU) || (rd_op_i == RGV_ALU_MSLT);

  // EXECUTE CONTROLS
  reg [1:0] esew_q;
  reg es8_q;  // element width one-hot, after widening or narrowing
  reg es16_q;
  reg es32_q;
  reg x_vs2_q;  // operand x sources
  reg x_lo8_q;
  reg x_hi8_q;
  reg x_lo16_q;
  reg x_hi16_q;
  reg y_vs1_q;  // operand y sources
  reg y_lo8_q;
  reg y_hi8_q;
  reg y_lo16_q;
  reg y_hi16_q;
  reg amt_vs1_q;  // shift amount sources, copies of the operand y sources
  reg amt_lo8_q;
  reg amt_hi8_q;
  reg amt_lo16_q;
  reg amt_hi16_q;
  reg ext_signed_q;
  reg inv_x_q;
  reg inv_y_q;
  reg sub_q;
  reg signed_q;
  reg shift_left_q;
  reg shift_arith_q;
  reg [3:0] vxrm_q;  // one-hot rounding mode
  reg res_and_q;  // result select, one-hot
  reg res_or_q;
  reg res_xor_q;
  reg res_shift_q;
  reg res_min_q;
  reg res_max_q;
  reg res_merge_q;
  reg res_sum_q;
  reg res_sat_q;
  reg res_avg_q;
  reg sat_cout_q;  // saturation condition
  reg sat_borrow_q;
  reg sat_ovf_q;
  reg sat_max_q;  // saturation value
  reg sat_signed_q;
  reg cmp_eq_q;  // compare select
  reg cmp_ne_q;
  reg cmp_lt_q;
  reg cmp_le_q;
  reg cmp_gt_q;
  reg narrow_q;
  reg clip_q;
  reg clipu_q;
  reg clips_q;
  reg dst8_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      esew_q <= RGV_SEW_8;
      es8_q <= 1'b1;
      es16_q <= 1'b0;
      es32_q <= 1'b0;
      x_vs2_q <= 1'b1;
      x_lo8_q <= 1'b0;
      x_hi8_q <= 1'b0;
      x_lo16_q <= 1'b0;
      x_hi16_q <= 1'b0;
      y_vs1_q <= 1'b1;
      y_lo8_q <= 1'b0;
      y_hi8_q <= 1'b0;
      y_lo16_q <= 1'b0;
      y_hi16_q <= 1'b0;
      amt_vs1_q <= 1'b1;
      amt_lo8_q <= 1'b0;
      amt_hi8_q <= 1'b0;
      amt_lo16_q <= 1'b0;
      amt_hi16_q <= 1'b0;
      ext_signed_q <= 1'b0;
      inv_x_q <= 1'b0;
      inv_y_q <= 1'b0;
      sub_q <= 1'b0;
      signed_q <= 1'b0;
      shift_left_q <= 1'b0;
      shift_arith_q <= 1'b0;
      vxrm_q <= 4'b0001;
      res_and_q <= 1'b0;
      res_or_q <= 1'b0;
      res_xor_q <= 1'b0;
      res_shift_q <= 1'b0;
      res_min_q <= 1'b0;
      res_max_q <= 1'b0;
      res_merge_q <= 1'b0;
      res_sum_q <= 1'b1;
      res_sat_q <= 1'b0;
      res_avg_q <= 1'b0;
      sat_cout_q <= 1'b0;
      sat_borrow_q <= 1'b0;
      sat_ovf_q <= 1'b0;
      sat_max_q <= 1'b0;
      sat_signed_q <= 1'b0;
      cmp_eq_q <= 1'b0;
      cmp_ne_q <= 1'b0;
      cmp_lt_q <= 1'b0;
      cmp_le_q <= 1'b0;
      cmp_gt_q <= 1'b0;
      narrow_q <= 1'b0;
      clip_q <= 1'b0;
      clipu_q <= 1'b0;
      clips_q <= 1'b0;
      dst8_q <= 1'b1;
    end else if (rd_load_i) begin
      esew_q <= rd_esew;
      es8_q <= (rd_esew == RGV_SEW_8);
      es16_q <= (rd_esew == RGV_SEW_16);
      es32_q <= (rd_esew != RGV_SEW_8) && (rd_esew != RGV_SEW_16);
      x_vs2_q <= !rd_ext_x;
      x_lo8_q <= rd_ext_x && !rd_half_i && rd_sew8;
      x_hi8_q <= rd_ext_x && rd_half_i && rd_sew8;
      x_lo16_q <= rd_ext_x && !rd_half_i && !rd_sew8;
      x_hi16_q <= rd_ext_x && rd_half_i && !rd_sew8;
      y_vs1_q <= rd_vv_i && !rd_ext_y;
      y_lo8_q <= rd_vv_i && rd_ext_y && !rd_half_i && rd_sew8;
      y_hi8_q <= rd_vv_i && rd_ext_y && rd_half_i && rd_sew8;
      y_lo16_q <= rd_vv_i && rd_ext_y && !rd_half_i && !rd_sew8;
      y_hi16_q <= rd_vv_i && rd_ext_y && rd_half_i && !rd_sew8;
      amt_vs1_q <= rd_vv_i && !rd_ext_y;
      amt_lo8_q <= rd_vv_i && rd_ext_y && !rd_half_i && rd_sew8;
      amt_hi8_q <= rd_vv_i && rd_ext_y && rd_half_i && rd_sew8;
      amt_lo16_q <= rd_vv_i && rd_ext_y && !rd_half_i && !rd_sew8;
      amt_hi16_q <= rd_vv_i && rd_ext_y && rd_half_i && !rd_sew8;
      ext_signed_q <= rd_wide_signed;
      inv_x_q <= rd_swap;
      inv_y_q <= rd_sub && !rd_swap;
      sub_q <= rd_sub;
      signed_q <= rd_signed;
      shift_left_q <= (rd_op_i == RGV_ALU_SLL);
      shift_arith_q <= (rd_op_i == RGV_ALU_SRA) || (rd_op_i == RGV_ALU_NSRA) ||
          (rd_op_i == RGV_ALU_NCLIP);
      vxrm_q <= 4'b0001 << rd_vxrm_i;
      res_and_q <= (rd_op_i == RGV_ALU_AND);
      res_or_q <= (rd_op_i == RGV_ALU_OR);
      res_xor_q <= (rd_op_i == RGV_ALU_XOR);
      res_shift_q <= rd_shift;
      res_min_q <= (rd_op_i == RGV_ALU_MINU) || (rd_op_i == RGV_ALU_MIN);
      res_max_q <= (rd_op_i == RGV_ALU_MAXU) || (rd_op_i == RGV_ALU_MAX);
      res_merge_q <= (rd_op_i == RGV_ALU_MERGE);
      res_sum_q <= rd_sum;
      res_sat_q <= rd_sat;
      res_avg_q <= rd_avg;
      sat_cout_q <= (rd_op_i == RGV_ALU_SADDU);
      sat_borrow_q <= (rd_op_i == RGV_ALU_SSUBU);
      sat_ovf_q <= (rd_op_i == RGV_ALU_SADD) || (rd_op_i == RGV_ALU_SSUB);
      sat_max_q <= (rd_op_i == RGV_ALU_SADDU);
      sat_signed_q <= (rd_op_i != RGV_ALU_SADDU) && (rd_op_i != RGV_ALU_SSUBU);
      cmp_eq_q <= (rd_op_i == RGV_ALU_MSEQ);
      cmp_ne_q <= (rd_op_i == RGV_ALU_MSNE);
      cmp_lt_q <= rd_less_lt;
      cmp_le_q <= rd_less_le;
      cmp_gt_q <= rd_cmp && !rd_less_lt && !rd_less_le && (rd_op_i != RGV_ALU_MSEQ) &&
          (rd_op_i != RGV_ALU_MSNE);
      narrow_q <= rd_narrow;
      clip_q <= (rd_op_i == RGV_ALU_NCLIPU) || (rd_op_i == RGV_ALU_NCLIP);
      clipu_q <= (rd_op_i == RGV_ALU_NCLIPU);
      clips_q <= (rd_op_i == RGV_ALU_NCLIP);
      dst8_q <= rd_sew8;
    end
  end

  // BYTE POSITIONS
  reg [EG_BYTES-1:0] top_byte;
  reg [EG_BYTES-1:0] first_byte;
  integer k;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      top_byte[k]   = es8_q | (es16_q & (k % 2 == 1)) | (es32_q & (k % 4 == 3));
      first_byte[k] = es8_q | (es16_q & (k % 2 == 0)) | (es32_q & (k % 4 == 0));
    end
  end

  // OPERANDS
  // Every source is selected by its own one-hot control, so the operand bits pass one
  // AND-OR level on their way to the adder.
  // The scalar operand is replicated and extended in RD, so it leaves a register.
  reg [127:0] rd_scalar_eg;
  always @* begin
    case (rd_sew_i)
      RGV_SEW_8:  rd_scalar_eg = {16{rd_scalar_i[7:0]}};
      RGV_SEW_16: rd_scalar_eg = {8{rd_scalar_i[15:0]}};
      default:    rd_scalar_eg = {4{rd_scalar_i}};
    endcase
  end

  wire [127:0] rd_scalar_opd = ({128{!rd_vv_i && !rd_ext_y}} & rd_scalar_eg) | extend_half(
      rd_scalar_eg[HALF_W-1:0],
      !rd_vv_i && rd_ext_y && rd_sew8,
      !rd_vv_i && rd_ext_y && !rd_sew8,
      rd_wide_signed
  );

  reg [127:0] scalar_opd_q;
  reg [127:0] scalar_amt_q;
  always @(posedge clk_i) begin
    if (rd_load_i) begin
      scalar_opd_q <= rd_scalar_opd;
      scalar_amt_q <= rd_scalar_opd;
    end
  end

  wire [127:0] opd_x = ({128{x_vs2_q}} & vs2_i) | extend_half(
      vs2_i[HALF_W-1:0], x_lo8_q, x_lo16_q, ext_signed_q
  ) | extend_half(
      vs2_i[127:HALF_W], x_hi8_q, x_hi16_q, ext_signed_q
  );
  wire [127:0] opd_y = ({128{y_vs1_q}} & vs1_i) | extend_half(
      vs1_i[HALF_W-1:0], y_lo8_q, y_lo16_q, ext_signed_q
  ) | extend_half(
      vs1_i[127:HALF_W], y_hi8_q, y_hi16_q, ext_signed_q
  ) | scalar_opd_q;

  // The shifter takes its amount through its own copy of the y select, so the large
  // fan-out of the amount bits is kept off the operand of the adder.
  wire [127:0] shamt = ({128{amt_vs1_q}} & vs1_i) | extend_half(
      vs1_i[HALF_W-1:0], amt_lo8_q, amt_lo16_q, ext_signed_q
  ) | extend_half(
      vs1_i[127:HALF_W], amt_hi8_q, amt_hi16_q, ext_signed_q
  ) | scalar_amt_q;

  // MAIN ADDER
  // Reverse subtract inverts x instead of swapping the operands.
  wire [127:0] add_a = opd_x ^ {128{inv_x_q}};
  wire [127:0] add_b = opd_y ^ {128{inv_y_q}};
  wire [127:0] add_sum;
  wire [15:0] add_cout;

  rgv_alu_add u_add (
      .a_i   (add_a),
      .b_i   (add_b),
      .cin_i ({EG_BYTES{sub_q}}),
      .esew_i(esew_q),
      .sum_o (add_sum),
      .cout_o(add_cout)
  );

  // per-byte flags, meaningful at element top bytes
  reg [EG_BYTES-1:0] sign_a;
  reg [EG_BYTES-1:0] ext_a;  // bit SEW of each operand, extended
  reg [EG_BYTES-1:0] ext_b;
  reg [EG_BYTES-1:0] less;  // bit SEW of the exact sum
  reg [EG_BYTES-1:0] overflow;
  reg [EG_BYTES-1:0] byte_eq;
  reg [EG_BYTES-1:0] elem_eq;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      sign_a[k] = add_a[8*k+7];
      ext_a[k] = signed_q & add_a[8*k+7];
      ext_b[k] = signed_q ? add_b[8*k+7] : sub_q;
      less[k] = ext_a[k] ^ ext_b[k] ^ add_cout[k];
      overflow[k] = (add_a[8*k+7] == add_b[8*k+7]) && (add_sum[8*k+7] != add_a[8*k+7]);
      byte_eq[k] = (opd_x[8*k+:8] == opd_y[8*k+:8]);
    end
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      elem_eq[k] = (es8_q & byte_eq[k]) | (es16_q & byte_eq[k|1] & byte_eq[k&14]) |
          (es32_q & (&byte_eq[(k&12)+:4]));
    end
  end

  // SATURATING ADD AND SUBTRACT
  wire [EG_BYTES-1:0] sat_byte = ({EG_BYTES{sat_cout_q}} & add_cout) |
      ({EG_BYTES{sat_borrow_q}} & ~add_cout) | ({EG_BYTES{sat_ovf_q}} & overflow);
  wire [EG_BYTES-1:0] sat_spread = spread_top(sat_byte, es8_q, es16_q, es32_q);
  wire [EG_BYTES-1:0] sign_spread = spread_top(sign_a, es8_q, es16_q, es32_q);
  wire [EG_BYTES-1:0] less_spread = spread_top(less, es8_q, es16_q, es32_q);

  reg [127:0] sat_value;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      if (!sat_signed_q) sat_value[8*k+:8] = {8{sat_max_q}};
      else if (top_byte[k]) sat_value[8*k+:8] = {sign_spread[k], {7{~sign_spread[k]}}};
      else sat_value[8*k+:8] = {8{~sign_spread[k]}};
    end
  end

  // AVERAGING
  // The halved sum is rebuilt from a half-adder row of the operands, so the rounding
  // bit enters a second adder as its carry-in instead of an increment after the first.
  wire [127:0] half_sum = add_a ^ add_b;
  wire [127:0] half_carry = add_a & add_b;
  reg [127:0] avg_a;
  reg [127:0] avg_b;
  reg [EG_BYTES-1:0] avg_round;
  reg low_carry;
  reg low_sum;
  reg next_sum;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      avg_a[8*k+:7] = half_sum[8*k+1+:7];
      if (top_byte[k] || k == EG_BYTES - 1) avg_a[8*k+7] = ext_a[k] ^ ext_b[k];
      else avg_a[8*k+7] = half_sum[8*k+8];
      avg_b[8*k+1+:7] = half_carry[8*k+1+:7];
      low_carry = (add_a[8*k] & add_b[8*k]) | (half_sum[8*k] & sub_q);
      avg_b[8*k] = first_byte[k] ? low_carry : half_carry[8*k];
      low_sum = half_sum[8*k] ^ sub_q;
      next_sum = half_sum[8*k+1] ^ low_carry;
      avg_round[k] = first_byte[k] & round_up(vxrm_q, low_sum, 1'b0, next_sum);
    end
  end

  wire [127:0] avg_sum;
  wire [ 15:0] unused_avg_cout;

  rgv_alu_add u_avg (
      .a_i   (avg_a),
      .b_i   (avg_b),
      .cin_i (avg_round),
      .esew_i(esew_q),
      .sum_o (avg_sum),
      .cout_o(unused_avg_cout)
  );

  // SHIFTER
  // One right shifter per width serves all three shifts: a left shift runs on the
  // bit-reversed operand. This keeps the fan-out of each shift amount bit low.
  function automatic [31:0] reverse(input [31:0] value, input integer width);
    integer j;
    begin
      reverse = 32'd0;
      for (j = 0; j < width; j = j + 1) reverse[j] = value[width-1-j];
    end
  endfunction

  reg [127:0] shift_8;
  reg [127:0] shift_16;
  reg [127:0] shift_32;
  reg [15:0] nar_round;  // at the first byte of each wide element
  reg [15:0] guard_16;
  reg [15:0] below_16;
  reg [31:0] guard_32;
  reg [31:0] below_32;
  reg [7:0] in_8;
  reg [15:0] in_16;
  reg [31:0] in_32;
  reg [31:0] out_32;
  reg [63:0] filled;
  reg fill;
  integer e;
  always @* begin
    nar_round = 16'd0;
    for (e = 0; e < 16; e = e + 1) begin
      out_32 = reverse({24'd0, opd_x[8*e+:8]}, 8);
      in_8   = shift_left_q ? out_32[7:0] : opd_x[8*e+:8];
      fill   = shift_arith_q & opd_x[8*e+7];
      out_32 = {{24{fill}}, in_8} >> shamt[8*e+:3];
      if (shift_left_q) out_32 = reverse(out_32, 8);
      shift_8[8*e+:8] = out_32[7:0];
    end
    for (e = 0; e < 8; e = e + 1) begin
      out_32 = reverse({16'd0, opd_x[16*e+:16]}, 16);
      in_16  = shift_left_q ? out_32[15:0] : opd_x[16*e+:16];
      fill   = shift_arith_q & opd_x[16*e+15];
      out_32 = {{16{fill}}, in_16} >> shamt[16*e+:4];
      if (shift_left_q) out_32 = reverse(out_32, 16);
      shift_16[16*e+:16] = out_32[15:0];
      below_16 = ~(16'hffff << shamt[16*e+:4]);
      guard_16 = below_16 ^ (below_16 >> 1);
      nar_round[2*e] = es16_q & clip_q &
          round_up(vxrm_q, |(opd_x[16*e+:16] & guard_16), |(opd_x[16*e+:16] & (below_16 >> 1)),
                   shift_16[16*e]);
    end
    for (e = 0; e < 4; e = e + 1) begin
      in_32 = shift_left_q ? reverse(opd_x[32*e+:32], 32) : opd_x[32*e+:32];
      fill = shift_arith_q & opd_x[32*e+31];
      filled = {{32{fill}}, in_32} >> shamt[32*e+:5];
      shift_32[32*e+:32] = shift_left_q ? reverse(filled[31:0], 32) : filled[31:0];
      below_32 = ~(32'hffffffff << shamt[32*e+:5]);
      guard_32 = below_32 ^ (below_32 >> 1);
      nar_round[4*e] = nar_round[4*e] |
          (es32_q & clip_q & round_up(vxrm_q, |(opd_x[32*e+:32] & guard_32),
                                      |(opd_x[32*e+:32] & (below_32 >> 1)), shift_32[32*e]));
    end
  end

  // the fill half of the last wide shift is shifted out
  wire unused_fill = &{1'b0, filled[63:32]};

  wire [127:0] shift_res = ({128{es8_q}} & shift_8) | ({128{es16_q}} & shift_16) |
      ({128{es32_q}} & shift_32);

  // NARROWING CLIP AND PACK
  // Both rounding outcomes are clipped from the shifted value and the round bit picks
  // one at the end, so no increment sits between the shifter and the clip.
  reg [15:0] clip_sat;
  reg [31:0] wide;
  reg [15:0] part_0;  // narrow value without and with the round increment
  reg [15:0] part_1;
  reg [16:0] top_0;  // bits that must all be equal for a signed fit
  reg carry_low;  // the increment carries past the kept low bits
  reg fits_0;
  reg fits_1;
  reg sign_0;
  reg sign_1;
  always @* begin
    narrow_o = {HALF_W{1'b0}};
    clip_sat = 16'd0;
    if (dst8_q) begin
      for (e = 0; e < 8; e = e + 1) begin
        wide[15:0] = shift_res[16*e+:16];
        wide[31:16] = 16'd0;
        top_0 = {8'd0, wide[15:7]};
        carry_low = &wide[6:0];
        fits_0 = !(clipu_q && (wide[15:8] != 8'd0)) &&
            !(clips_q && (top_0[8:0] != 9'd0) && (top_0[8:0] != 9'h1ff));
        fits_1 = !(clipu_q && !((wide[15:8] == 8'd0) && (wide[7:0] != 8'hff)) &&
                   (wide[15:0] != 16'hffff)) &&
            !(clips_q && (carry_low ? (top_0[8:1] != 8'hff) :
                          (top_0[8:0] != 9'd0) && (top_0[8:0] != 9'h1ff)));
        sign_0 = wide[15];
        sign_1 = wide[15] ^ (&wide[14:0]);
        part_0[7:0] = wide[7:0];
        part_1[7:0] = wide[7:0] + 8'd1;
        if (!fits_0) part_0[7:0] = clipu_q ? 8'hff : (sign_0 ? 8'h80 : 8'h7f);
        if (!fits_1) part_1[7:0] = clipu_q ? 8'hff : (sign_1 ? 8'h80 : 8'h7f);
        part_0[15:8] = 8'd0;
        part_1[15:8] = 8'd0;
        clip_sat[e] = nar_round[2*e] ? !fits_1 : !fits_0;
        narrow_o[8*e+:8] = nar_round[2*e] ? part_1[7:0] : part_0[7:0];
      end
    end else begin
      for (e = 0; e < 4; e = e + 1) begin
        wide = shift_res[32*e+:32];
        top_0 = wide[31:15];
        carry_low = &wide[14:0];
        fits_0 = !(clipu_q && (wide[31:16] != 16'd0)) &&
            !(clips_q && (top_0 != 17'd0) && (top_0 != 17'h1ffff));
        fits_1 = !(clipu_q && !((wide[31:16] == 16'd0) && (wide[15:0] != 16'hffff)) &&
                   (wide != 32'hffffffff)) &&
            !(clips_q && (carry_low ? (top_0[16:1] != 16'hffff) :
                          (top_0 != 17'd0) && (top_0 != 17'h1ffff)));
        sign_0 = wide[31];
        sign_1 = wide[31] ^ (&wide[30:0]);
        part_0 = wide[15:0];
        part_1 = wide[15:0] + 16'd1;
        if (!fits_0) part_0 = clipu_q ? 16'hffff : (sign_0 ? 16'h8000 : 16'h7fff);
        if (!fits_1) part_1 = clipu_q ? 16'hffff : (sign_1 ? 16'h8000 : 16'h7fff);
        clip_sat[e] = nar_round[4*e] ? !fits_1 : !fits_0;
        narrow_o[16*e+:16] = nar_round[4*e] ? part_1 : part_0;
      end
    end
  end

  // COMPARES
  wire [EG_BYTES-1:0] cmp_byte = ({EG_BYTES{cmp_eq_q}} & elem_eq) |
      ({EG_BYTES{cmp_ne_q}} & ~elem_eq) | ({EG_BYTES{cmp_lt_q}} & less) |
      ({EG_BYTES{cmp_le_q}} & (less | elem_eq)) | ({EG_BYTES{cmp_gt_q}} & ~(less | elem_eq));

  assign cmp_o = cmp_byte;
  assign sat_o = narrow_q ? clip_sat : gather_top(sat_byte, es8_q, es16_q, es32_q);

  // RESULT SELECT
  // Results known before the adder finishes are merged first, and the adder's
  // results join at the last level under their late per-byte selects.
  wire [EG_BYTES-1:0] merge_spread = expand_elem(sel_i, es8_q, es16_q, es32_q);
  reg [127:0] early_res;
  reg [127:0] late_res;
  reg [EG_BYTES-1:0] take_sum;
  reg [EG_BYTES-1:0] take_sat;
  reg [EG_BYTES-1:0] take_x;
  reg [EG_BYTES-1:0] take_y;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      early_res[8*k+:8] = ({8{res_and_q}} & opd_x[8*k+:8] & opd_y[8*k+:8]) |
          ({8{res_or_q}} & (opd_x[8*k+:8] | opd_y[8*k+:8])) |
          ({8{res_xor_q}} & (opd_x[8*k+:8] ^ opd_y[8*k+:8])) |
          ({8{res_shift_q}} & shift_res[8*k+:8]) |
          ({8{res_merge_q & merge_spread[k]}} & opd_y[8*k+:8]) |
          ({8{res_merge_q & ~merge_spread[k]}} & opd_x[8*k+:8]);
      take_sum[k] = res_sum_q | (res_sat_q & ~sat_spread[k]);
      take_sat[k] = res_sat_q & sat_spread[k];
      take_x[k] = (res_min_q & less_spread[k]) | (res_max_q & ~less_spread[k]);
      take_y[k] = (res_min_q & ~less_spread[k]) | (res_max_q & less_spread[k]);
      late_res[8*k+:8] = ({8{take_sum[k]}} & add_sum[8*k+:8]) |
          ({8{take_sat[k]}} & sat_value[8*k+:8]) | ({8{res_avg_q}} & avg_sum[8*k+:8]) |
          ({8{take_x[k]}} & opd_x[8*k+:8]) | ({8{take_y[k]}} & opd_y[8*k+:8]);
    end
  end

  assign res_o = early_res | late_res;

endmodule
