// ALU execute datapath for one 128-bit element group.
module rgv_alu_dp (
    input  wire [  5:0] op_i,
    input  wire [  1:0] sew_i,
    input  wire         vv_i,        // second operand is vs1, else the scalar
    input  wire         wide_vs2_i,
    input  wire         half_i,      // narrow source half (widening), result half (narrowing)
    input  wire [  1:0] vxrm_i,
    input  wire [ 15:0] sel_i,       // per element: merge takes the second operand
    input  wire [127:0] vs2_i,
    input  wire [127:0] vs1_i,
    input  wire [ 31:0] scalar_i,
    output reg  [127:0] res_o,
    output reg  [ 63:0] narrow_o,
    output wire [ 15:0] cmp_o,
    output wire [ 15:0] sat_o
);

  `include "rgv_defines.vh"

  localparam integer EG_BYTES = 16;
  localparam integer HALF_W = 64;

  // ELEMENT GEOMETRY HELPERS
  // Flags sit at the top byte (or the first byte) of each element.
  function automatic [EG_BYTES-1:0] spread_top(input [EG_BYTES-1:0] flag, input [1:0] esew);
    integer k;
    begin
      for (k = 0; k < EG_BYTES; k = k + 1) begin
        case (esew)
          RGV_SEW_8:  spread_top[k] = flag[k];
          RGV_SEW_16: spread_top[k] = flag[k|1];
          default:    spread_top[k] = flag[k|3];
        endcase
      end
    end
  endfunction

  function automatic [EG_BYTES-1:0] gather_top(input [EG_BYTES-1:0] flag, input [1:0] esew);
    integer j;
    begin
      gather_top = {EG_BYTES{1'b0}};
      for (j = 0; j < EG_BYTES; j = j + 1) begin
        case (esew)
          RGV_SEW_8:  gather_top[j] = flag[j];
          RGV_SEW_16: if (j < 8) gather_top[j] = flag[2*j+1];
          default:    if (j < 4) gather_top[j] = flag[4*j+3];
        endcase
      end
    end
  endfunction

  function automatic [EG_BYTES-1:0] expand_elem(input [EG_BYTES-1:0] flag, input [1:0] esew);
    integer k;
    begin
      for (k = 0; k < EG_BYTES; k = k + 1) begin
        case (esew)
          RGV_SEW_8:  expand_elem[k] = flag[k];
          RGV_SEW_16: expand_elem[k] = flag[k/2];
          default:    expand_elem[k] = flag[k/4];
        endcase
      end
    end
  endfunction

  function automatic [127:0] extend_half(input [HALF_W-1:0] half, input [1:0] sew, input sgn);
    integer j;
    begin
      extend_half = 128'd0;
      if (sew == RGV_SEW_8) begin
        for (j = 0; j < 8; j = j + 1) begin
          extend_half[16*j+:16] = {{8{sgn & half[8*j+7]}}, half[8*j+:8]};
        end
      end else begin
        for (j = 0; j < 4; j = j + 1) begin
          extend_half[32*j+:32] = {{16{sgn & half[16*j+15]}}, half[16*j+:16]};
        end
      end
    end
  endfunction

  // guard bit, sticky bits below it, and lsb of the kept part
  function automatic round_up(input [1:0] vxrm, input guard, input sticky, input lsb);
    begin
      case (vxrm)
        RGV_VXRM_RNU: round_up = guard;
        RGV_VXRM_RNE: round_up = guard & (sticky | lsb);
        RGV_VXRM_RDN: round_up = 1'b0;
        default:      round_up = ~lsb & (guard | sticky);
      endcase
    end
  endfunction

  // OPERATION CLASSES
  wire op_widen = (op_i == RGV_ALU_WADDU) || (op_i == RGV_ALU_WADD) ||
                  (op_i == RGV_ALU_WSUBU) || (op_i == RGV_ALU_WSUB);
  wire op_narrow = (op_i == RGV_ALU_NSRL) || (op_i == RGV_ALU_NSRA) ||
                   (op_i == RGV_ALU_NCLIPU) || (op_i == RGV_ALU_NCLIP);
  wire op_clip = (op_i == RGV_ALU_NCLIPU) || (op_i == RGV_ALU_NCLIP);
  wire op_avg = (op_i == RGV_ALU_AADDU) || (op_i == RGV_ALU_AADD) ||
                (op_i == RGV_ALU_ASUBU) || (op_i == RGV_ALU_ASUB);
  wire op_cmp = op_i[5];
  wire op_minmax = (op_i == RGV_ALU_MINU) || (op_i == RGV_ALU_MIN) ||
                   (op_i == RGV_ALU_MAXU) || (op_i == RGV_ALU_MAX);
  wire op_swap = (op_i == RGV_ALU_RSUB);
  wire op_sub = (op_i == RGV_ALU_SUB) || op_swap || (op_i == RGV_ALU_SSUBU) ||
                (op_i == RGV_ALU_SSUB) || (op_i == RGV_ALU_ASUBU) || (op_i == RGV_ALU_ASUB) ||
                (op_i == RGV_ALU_WSUBU) || (op_i == RGV_ALU_WSUB) || op_minmax || op_cmp;
  wire op_signed = (op_i == RGV_ALU_SADD) || (op_i == RGV_ALU_SSUB) || (op_i == RGV_ALU_AADD) ||
                   (op_i == RGV_ALU_ASUB) || (op_i == RGV_ALU_MIN) || (op_i == RGV_ALU_MAX) ||
                   (op_i == RGV_ALU_MSLT) || (op_i == RGV_ALU_MSLE) || (op_i == RGV_ALU_MSGT);
  wire op_wide_signed = (op_i == RGV_ALU_WADD) || (op_i == RGV_ALU_WSUB);
  wire op_arith_shift = (op_i == RGV_ALU_SRA) || (op_i == RGV_ALU_NSRA) || (op_i == RGV_ALU_NCLIP);
  wire op_left_shift = (op_i == RGV_ALU_SLL);

  wire [1:0] esew = (op_widen || op_narrow) ? sew_i + 2'd1 : sew_i;

  // OPERANDS
  reg [127:0] scalar_eg;
  always @* begin
    case (sew_i)
      RGV_SEW_8:  scalar_eg = {16{scalar_i[7:0]}};
      RGV_SEW_16: scalar_eg = {8{scalar_i[15:0]}};
      default:    scalar_eg = {4{scalar_i}};
    endcase
  end

  wire [127:0] src1 = vv_i ? vs1_i : scalar_eg;
  wire [HALF_W-1:0] src1_half = half_i ? src1[127:64] : src1[63:0];
  wire [HALF_W-1:0] src2_half = half_i ? vs2_i[127:64] : vs2_i[63:0];

  wire [127:0] opd_x = (op_widen && !wide_vs2_i) ? extend_half(
      src2_half, sew_i, op_wide_signed
  ) : vs2_i;
  wire [127:0] opd_y = (op_widen || op_narrow) ? extend_half(
      src1_half, sew_i, op_wide_signed
  ) : src1;

  // MAIN ADDER
  wire [127:0] add_a = op_swap ? opd_y : opd_x;
  wire [127:0] add_b_raw = op_swap ? opd_x : opd_y;
  wire [127:0] add_b = op_sub ? ~add_b_raw : add_b_raw;
  wire [127:0] add_sum;
  wire [15:0] add_cout;

  rgv_alu_add u_add (
      .a_i   (add_a),
      .b_i   (add_b),
      .cin_i ({EG_BYTES{op_sub}}),
      .esew_i(esew),
      .sum_o (add_sum),
      .cout_o(add_cout)
  );

  // per-byte flags, meaningful at element top bytes
  reg [EG_BYTES-1:0] sign_a;
  reg [EG_BYTES-1:0] sign_b;
  reg [EG_BYTES-1:0] extra_bit;  // bit SEW of the exact sum
  reg [EG_BYTES-1:0] overflow;
  reg [EG_BYTES-1:0] byte_eq;
  reg [EG_BYTES-1:0] elem_eq;
  integer k;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      sign_a[k] = add_a[8*k+7];
      sign_b[k] = add_b[8*k+7];
      extra_bit[k] = op_signed ? (sign_a[k] ^ sign_b[k] ^ add_cout[k]) : (op_sub ^ add_cout[k]);
      overflow[k] = (sign_a[k] == sign_b[k]) && (add_sum[8*k+7] != sign_a[k]);
      byte_eq[k] = (opd_x[8*k+:8] == opd_y[8*k+:8]);
    end
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      case (esew)
        RGV_SEW_8:  elem_eq[k] = byte_eq[k];
        RGV_SEW_16: elem_eq[k] = byte_eq[k|1] & byte_eq[k&14];
        default:    elem_eq[k] = &byte_eq[(k&12)+:4];
      endcase
    end
  end

  wire [EG_BYTES-1:0] less = extra_bit;

  // SATURATING ADD AND SUBTRACT
  reg  [EG_BYTES-1:0] sat_byte;
  always @* begin
    case (op_i)
      RGV_ALU_SADDU: sat_byte = add_cout;
      RGV_ALU_SSUBU: sat_byte = ~add_cout;
      RGV_ALU_SADD, RGV_ALU_SSUB: sat_byte = overflow;
      default: sat_byte = {EG_BYTES{1'b0}};
    endcase
  end

  wire [EG_BYTES-1:0] sat_spread = spread_top(sat_byte, esew);
  wire [EG_BYTES-1:0] sign_spread = spread_top(sign_a, esew);
  wire [EG_BYTES-1:0] less_spread = spread_top(less, esew);
  reg  [EG_BYTES-1:0] top_byte;
  reg  [EG_BYTES-1:0] first_byte;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      case (esew)
        RGV_SEW_8: begin
          top_byte[k]   = 1'b1;
          first_byte[k] = 1'b1;
        end
        RGV_SEW_16: begin
          top_byte[k]   = (k % 2 == 1);
          first_byte[k] = (k % 2 == 0);
        end
        default: begin
          top_byte[k]   = (k % 4 == 3);
          first_byte[k] = (k % 4 == 0);
        end
      endcase
    end
  end

  reg [127:0] sat_value;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      case (op_i)
        RGV_ALU_SADDU: sat_value[8*k+:8] = 8'hff;
        RGV_ALU_SSUBU: sat_value[8*k+:8] = 8'h00;
        default: begin
          if (top_byte[k]) sat_value[8*k+:8] = {sign_spread[k], {7{~sign_spread[k]}}};
          else sat_value[8*k+:8] = {8{~sign_spread[k]}};
        end
      endcase
    end
  end

  // AVERAGING: halve the exact sum, then round through the increment adder
  reg [127:0] avg_base;
  reg [EG_BYTES-1:0] avg_round;
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      if (k == EG_BYTES - 1) avg_base[8*k+:8] = {extra_bit[k], add_sum[8*k+1+:7]};
      else if (top_byte[k]) avg_base[8*k+:8] = {extra_bit[k], add_sum[8*k+1+:7]};
      else avg_base[8*k+:8] = {add_sum[8*k+8], add_sum[8*k+1+:7]};
      avg_round[k] = round_up(vxrm_i, add_sum[8*k], 1'b0, add_sum[8*k+1]);
    end
  end

  // SHIFTER
  reg [127:0] shift_8;
  reg [127:0] shift_16;
  reg [127:0] shift_32;
  reg [15:0] nar_round;  // at the first byte of each wide element
  reg [15:0] guard_16;
  reg [15:0] below_16;
  reg [31:0] guard_32;
  reg [31:0] below_32;
  integer e;
  always @* begin
    nar_round = 16'd0;
    for (e = 0; e < 16; e = e + 1) begin
      if (op_left_shift) shift_8[8*e+:8] = opd_x[8*e+:8] << opd_y[8*e+:3];
      else if (op_arith_shift) shift_8[8*e+:8] = $signed(opd_x[8*e+:8]) >>> opd_y[8*e+:3];
      else shift_8[8*e+:8] = opd_x[8*e+:8] >> opd_y[8*e+:3];
    end
    for (e = 0; e < 8; e = e + 1) begin
      if (op_left_shift) shift_16[16*e+:16] = opd_x[16*e+:16] << opd_y[16*e+:4];
      else if (op_arith_shift) shift_16[16*e+:16] = $signed(opd_x[16*e+:16]) >>> opd_y[16*e+:4];
      else shift_16[16*e+:16] = opd_x[16*e+:16] >> opd_y[16*e+:4];
      below_16 = ~(16'hffff << opd_y[16*e+:4]);
      guard_16 = below_16 ^ (below_16 >> 1);
      if (esew == RGV_SEW_16)
        nar_round[2*e] = op_clip & round_up(
          vxrm_i,
          |(opd_x[16*e+:16] & guard_16),
          |(opd_x[16*e+:16] & (below_16 >> 1)),
          shift_16[16*e]
        );
    end
    for (e = 0; e < 4; e = e + 1) begin
      if (op_left_shift) shift_32[32*e+:32] = opd_x[32*e+:32] << opd_y[32*e+:5];
      else if (op_arith_shift) shift_32[32*e+:32] = $signed(opd_x[32*e+:32]) >>> opd_y[32*e+:5];
      else shift_32[32*e+:32] = opd_x[32*e+:32] >> opd_y[32*e+:5];
      below_32 = ~(32'hffffffff << opd_y[32*e+:5]);
      guard_32 = below_32 ^ (below_32 >> 1);
      if (esew == RGV_SEW_32)
        nar_round[4*e] = op_clip & round_up(
          vxrm_i,
          |(opd_x[32*e+:32] & guard_32),
          |(opd_x[32*e+:32] & (below_32 >> 1)),
          shift_32[32*e]
        );
    end
  end

  reg [127:0] shift_res;
  always @* begin
    case (esew)
      RGV_SEW_8:  shift_res = shift_8;
      RGV_SEW_16: shift_res = shift_16;
      default:    shift_res = shift_32;
    endcase
  end

  // INCREMENT ADDER, SHARED BY AVERAGING AND NARROWING CLIP
  wire [127:0] inc_sum;
  wire [ 15:0] unused_inc_cout;

  rgv_alu_add u_inc (
      .a_i   (op_avg ? avg_base : shift_res),
      .b_i   (128'd0),
      .cin_i ((op_avg ? avg_round : nar_round) & first_byte),
      .esew_i(esew),
      .sum_o (inc_sum),
      .cout_o(unused_inc_cout)
  );

  // NARROWING CLIP AND PACK
  reg [15:0] clip_sat;
  reg        fits;
  always @* begin
    narrow_o = {HALF_W{1'b0}};
    clip_sat = 16'd0;
    fits = 1'b1;
    if (sew_i == RGV_SEW_8) begin
      for (e = 0; e < 8; e = e + 1) begin
        if (op_i == RGV_ALU_NCLIPU) fits = (inc_sum[16*e+8+:8] == 8'd0);
        else if (op_i == RGV_ALU_NCLIP)
          fits = (inc_sum[16*e+7+:9] == 9'd0) || (&inc_sum[16*e+7+:9]);
        else fits = 1'b1;
        clip_sat[e] = ~fits;
        if (fits) narrow_o[8*e+:8] = inc_sum[16*e+:8];
        else if (op_i == RGV_ALU_NCLIPU) narrow_o[8*e+:8] = 8'hff;
        else narrow_o[8*e+:8] = inc_sum[16*e+15] ? 8'h80 : 8'h7f;
      end
    end else begin
      for (e = 0; e < 4; e = e + 1) begin
        if (op_i == RGV_ALU_NCLIPU) fits = (inc_sum[32*e+16+:16] == 16'd0);
        else if (op_i == RGV_ALU_NCLIP)
          fits = (inc_sum[32*e+15+:17] == 17'd0) || (&inc_sum[32*e+15+:17]);
        else fits = 1'b1;
        clip_sat[e] = ~fits;
        if (fits) narrow_o[16*e+:16] = inc_sum[32*e+:16];
        else if (op_i == RGV_ALU_NCLIPU) narrow_o[16*e+:16] = 16'hffff;
        else narrow_o[16*e+:16] = inc_sum[32*e+31] ? 16'h8000 : 16'h7fff;
      end
    end
  end

  // COMPARES
  reg [EG_BYTES-1:0] cmp_byte;
  always @* begin
    case (op_i)
      RGV_ALU_MSEQ: cmp_byte = elem_eq;
      RGV_ALU_MSNE: cmp_byte = ~elem_eq;
      RGV_ALU_MSLTU, RGV_ALU_MSLT: cmp_byte = less;
      RGV_ALU_MSLEU, RGV_ALU_MSLE: cmp_byte = less | elem_eq;
      default: cmp_byte = ~(less | elem_eq);
    endcase
  end

  assign cmp_o = gather_top(cmp_byte, esew);
  assign sat_o = op_narrow ? clip_sat : gather_top(sat_byte, esew);

  // RESULT SELECT
  wire [EG_BYTES-1:0] merge_spread = expand_elem(sel_i, esew);
  always @* begin
    for (k = 0; k < EG_BYTES; k = k + 1) begin
      case (op_i)
        RGV_ALU_AND: res_o[8*k+:8] = opd_x[8*k+:8] & opd_y[8*k+:8];
        RGV_ALU_OR: res_o[8*k+:8] = opd_x[8*k+:8] | opd_y[8*k+:8];
        RGV_ALU_XOR: res_o[8*k+:8] = opd_x[8*k+:8] ^ opd_y[8*k+:8];
        RGV_ALU_SLL, RGV_ALU_SRL, RGV_ALU_SRA: res_o[8*k+:8] = shift_res[8*k+:8];
        RGV_ALU_MINU, RGV_ALU_MIN: res_o[8*k+:8] = less_spread[k] ? opd_x[8*k+:8] : opd_y[8*k+:8];
        RGV_ALU_MAXU, RGV_ALU_MAX: res_o[8*k+:8] = less_spread[k] ? opd_y[8*k+:8] : opd_x[8*k+:8];
        RGV_ALU_MERGE: res_o[8*k+:8] = merge_spread[k] ? opd_y[8*k+:8] : opd_x[8*k+:8];
        RGV_ALU_SADDU, RGV_ALU_SADD, RGV_ALU_SSUBU, RGV_ALU_SSUB:
        res_o[8*k+:8] = sat_spread[k] ? sat_value[8*k+:8] : add_sum[8*k+:8];
        RGV_ALU_AADDU, RGV_ALU_AADD, RGV_ALU_ASUBU, RGV_ALU_ASUB: res_o[8*k+:8] = inc_sum[8*k+:8];
        default: res_o[8*k+:8] = add_sum[8*k+:8];
      endcase
    end
  end

endmodule
