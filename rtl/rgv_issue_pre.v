// Issue predecode: instruction class, unit, operation and operand shape, independent of vtype.
`include "rgv_widths.vh"

module rgv_issue_pre (
    input  wire [`RGV_INSN_W-1:0] insn_i,
    input  wire [  `RGV_XLEN-1:0] rs1_i,
    input  wire [  `RGV_XLEN-1:0] rs2_i,
    output wire                   illegal_o,
    output wire [`RGV_UNIT_W-1:0] unit_o,
    output wire [  `RGV_OP_W-1:0] op_o,
    output wire [`RGV_OPND_W-1:0] opnd_o,
    output wire                   vset_o,
    output wire                   csr_o,
    output wire                   uses_vs1_o,
    output wire                   uses_vs2_o,
    output wire                   reads_vd_o,
    output wire                   writes_vd_o,
    output wire                   wide_d_o,
    output wire                   wide_vs2_o,
    output wire                   mask_d_o,
    output wire                   single_d_o,
    output wire                   single_vs1_o,
    output wire                   single_vs2_o,
    output wire                   red_o,
    output wire                   slideup_o,
    output wire                   mem_o,
    output wire [ `RGV_MOP_W-1:0] mop_o,
    output wire [ `RGV_EEW_W-1:0] eew_o,
    output wire                   csr_sync_o,
    output wire                   csr_write_o,
    output wire                   vset_keep_o,
    output wire                   vset_max_o,
    output wire [  `RGV_XLEN-1:0] scalar_o,
    output wire [  `RGV_XLEN-1:0] rs2_o
);

  `include "rgv_defines.vh"

  // MAJOR OPCODES AND FUNCT3 GROUPS
  localparam [6:0] OPC_OPV = 7'b1010111;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;
  localparam [2:0] F3_OPIVV = 3'b000;
  localparam [2:0] F3_OPMVV = 3'b010;
  localparam [2:0] F3_OPIVI = 3'b011;
  localparam [2:0] F3_OPIVX = 3'b100;
  localparam [2:0] F3_OPMVX = 3'b110;
  localparam [2:0] F3_OPCFG = 3'b111;

  // FIELDS
  wire [ 6:0] opcode = insn_i[6:0];
  wire [ 2:0] funct3 = insn_i[14:12];
  wire [ 5:0] funct6 = insn_i[31:26];
  wire        vm = insn_i[25];
  wire [ 4:0] field_vs2 = insn_i[24:20];
  wire [ 4:0] field_vs1 = insn_i[19:15];
  wire [ 4:0] field_vd = insn_i[11:7];
  wire [31:0] simm5 = {{27{insn_i[19]}}, insn_i[19:15]};
  wire [31:0] uimm5 = {27'd0, insn_i[19:15]};

  wire        form_v = (funct3 == F3_OPIVV) || (funct3 == F3_OPMVV);
  wire        form_x = (funct3 == F3_OPIVX) || (funct3 == F3_OPMVX);
  wire        form_i = (funct3 == F3_OPIVI);
  wire        group_opi = (funct3 == F3_OPIVV) || (funct3 == F3_OPIVX) || (funct3 == F3_OPIVI);
  wire        group_opm = (funct3 == F3_OPMVV) || (funct3 == F3_OPMVX);

  // ARITHMETIC TABLE
  reg         arith_known;
  reg         arith_ok_v;
  reg         arith_ok_x;
  reg         arith_ok_i;
  reg         arith_bad;
  reg  [ 2:0] arith_unit;
  reg  [ 5:0] arith_op;
  reg         arith_uimm;
  reg         arith_no_vs2;
  reg         arith_no_vs1;
  reg         arith_no_vd;
  reg         arith_reads_vd;
  reg         arith_wide_d;
  reg         arith_wide_vs2;
  reg         arith_mask_d;
  reg         arith_single_d;
  reg         arith_single_vs2;
  reg         arith_red;
  reg         arith_slideup;

  always @(*) begin
    arith_known      = 1'b1;
    arith_ok_v       = 1'b1;
    arith_ok_x       = 1'b1;
    arith_ok_i       = 1'b0;
    arith_bad        = 1'b0;
    arith_unit       = RGV_UNIT_ALU0[2:0];
    arith_op         = RGV_ALU_ADD;
    arith_uimm       = 1'b0;
    arith_no_vs2     = 1'b0;
    arith_no_vs1     = 1'b0;
    arith_no_vd      = 1'b0;
    arith_reads_vd   = 1'b0;
    arith_wide_d     = 1'b0;
    arith_wide_vs2   = 1'b0;
    arith_mask_d     = 1'b0;
    arith_single_d   = 1'b0;
    arith_single_vs2 = 1'b0;
    arith_red        = 1'b0;
    arith_slideup    = 1'b0;
    if (group_opi) begin
      case (funct6)
        6'b000000: begin
          arith_op   = RGV_ALU_ADD;
          arith_ok_i = 1'b1;
        end
        6'b000010: arith_op = RGV_ALU_SUB;
        6'b000011: begin
          arith_op   = RGV_ALU_RSUB;
          arith_ok_v = 1'b0;
          arith_ok_i = 1'b1;
        end
        6'b000100: arith_op = RGV_ALU_MINU;
        6'b000101: arith_op = RGV_ALU_MIN;
        6'b000110: arith_op = RGV_ALU_MAXU;
        6'b000111: arith_op = RGV_ALU_MAX;
        6'b001001: begin
          arith_op   = RGV_ALU_AND;
          arith_ok_i = 1'b1;
        end
        6'b001010: begin
          arith_op   = RGV_ALU_OR;
          arith_ok_i = 1'b1;
        end
        6'b001011: begin
          arith_op   = RGV_ALU_XOR;
          arith_ok_i = 1'b1;
        end
        6'b001110: begin
          arith_unit    = RGV_UNIT_RDP[2:0];
          arith_op      = RGV_RDP_SLIDEUP;
          arith_ok_v    = 1'b0;
          arith_ok_i    = 1'b1;
          arith_uimm    = 1'b1;
          arith_slideup = 1'b1;
        end
        6'b001111: begin
          arith_unit = RGV_UNIT_RDP[2:0];
          arith_op   = RGV_RDP_SLIDEDOWN;
          arith_ok_v = 1'b0;
          arith_ok_i = 1'b1;
          arith_uimm = 1'b1;
        end
        // vmerge when masked, vmv.v.* with vs2 = 0 when not
        6'b010111: begin
          arith_op     = RGV_ALU_MERGE;
          arith_ok_i   = 1'b1;
          arith_no_vs2 = vm;
          arith_bad    = vm && (field_vs2 != 5'd0);
        end
        6'b011000: begin
          arith_op     = RGV_ALU_MSEQ;
          arith_ok_i   = 1'b1;
          arith_mask_d = 1'b1;
        end
        6'b011001: begin
          arith_op     = RGV_ALU_MSNE;
          arith_ok_i   = 1'b1;
          arith_mask_d = 1'b1;
        end
        6'b011010: begin
          arith_op     = RGV_ALU_MSLTU;
          arith_mask_d = 1'b1;
        end
        6'b011011: begin
          arith_op     = RGV_ALU_MSLT;
          arith_mask_d = 1'b1;
        end
        6'b011100: begin
          arith_op     = RGV_ALU_MSLEU;
          arith_ok_i   = 1'b1;
          arith_mask_d = 1'b1;
        end
        6'b011101: begin
          arith_op     = RGV_ALU_MSLE;
          arith_ok_i   = 1'b1;
          arith_mask_d = 1'b1;
        end
        6'b011110: begin
          arith_op     = RGV_ALU_MSGTU;
          arith_ok_v   = 1'b0;
          arith_ok_i   = 1'b1;
          arith_mask_d = 1'b1;
        end
        6'b011111: begin
          arith_op     = RGV_ALU_MSGT;
          arith_ok_v   = 1'b0;
          arith_ok_i   = 1'b1;
          arith_mask_d = 1'b1;
        end
        6'b100000: begin
          arith_op   = RGV_ALU_SADDU;
          arith_ok_i = 1'b1;
        end
        6'b100001: begin
          arith_op   = RGV_ALU_SADD;
          arith_ok_i = 1'b1;
        end
        6'b100010: arith_op = RGV_ALU_SSUBU;
        6'b100011: arith_op = RGV_ALU_SSUB;
        6'b100101: begin
          arith_op   = RGV_ALU_SLL;
          arith_ok_i = 1'b1;
          arith_uimm = 1'b1;
        end
        6'b100111: begin
          arith_unit = RGV_UNIT_MUL[2:0];
          arith_op   = RGV_MUL_SMUL;
        end
        6'b101000: begin
          arith_op   = RGV_ALU_SRL;
          arith_ok_i = 1'b1;
          arith_uimm = 1'b1;
        end
        6'b101001: begin
          arith_op   = RGV_ALU_SRA;
          arith_ok_i = 1'b1;
          arith_uimm = 1'b1;
        end
        6'b101100: begin
          arith_op       = RGV_ALU_NSRL;
          arith_ok_i     = 1'b1;
          arith_uimm     = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b101101: begin
          arith_op       = RGV_ALU_NSRA;
          arith_ok_i     = 1'b1;
          arith_uimm     = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b101110: begin
          arith_op       = RGV_ALU_NCLIPU;
          arith_ok_i     = 1'b1;
          arith_uimm     = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b101111: begin
          arith_op       = RGV_ALU_NCLIP;
          arith_ok_i     = 1'b1;
          arith_uimm     = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b110000: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_WREDSUMU;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_wide_d   = 1'b1;
          arith_single_d = 1'b1;
        end
        6'b110001: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_WREDSUM;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_wide_d   = 1'b1;
          arith_single_d = 1'b1;
        end
        default:   arith_known = 1'b0;
      endcase
    end else begin
      case (funct6)
        6'b000000: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_REDSUM;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_single_d = 1'b1;
        end
        6'b000100: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_REDMINU;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_single_d = 1'b1;
        end
        6'b000101: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_REDMIN;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_single_d = 1'b1;
        end
        6'b000110: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_REDMAXU;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_single_d = 1'b1;
        end
        6'b000111: begin
          arith_unit     = RGV_UNIT_RDP[2:0];
          arith_op       = RGV_RDP_REDMAX;
          arith_ok_x     = 1'b0;
          arith_red      = 1'b1;
          arith_single_d = 1'b1;
        end
        6'b001000: arith_op = RGV_ALU_AADDU;
        6'b001001: arith_op = RGV_ALU_AADD;
        6'b001010: arith_op = RGV_ALU_ASUBU;
        6'b001011: arith_op = RGV_ALU_ASUB;
        // vmv.x.s (vs1 = 0) and vmv.s.x (vs2 = 0), unmasked only
        6'b010000: begin
          arith_unit = RGV_UNIT_RDP[2:0];
          arith_bad  = !vm;
          if (form_v) begin
            arith_op         = RGV_RDP_MVXS;
            arith_no_vs1     = 1'b1;
            arith_no_vd      = 1'b1;
            arith_single_vs2 = 1'b1;
            arith_bad        = !vm || (field_vs1 != 5'd0);
          end else begin
            arith_op       = RGV_RDP_MVSX;
            arith_no_vs2   = 1'b1;
            arith_single_d = 1'b1;
            arith_bad      = !vm || (field_vs2 != 5'd0);
          end
        end
        6'b100100: begin
          arith_unit = RGV_UNIT_MUL[2:0];
          arith_op   = RGV_MUL_MULHU;
        end
        6'b100101: begin
          arith_unit = RGV_UNIT_MUL[2:0];
          arith_op   = RGV_MUL_MUL;
        end
        6'b100110: begin
          arith_unit = RGV_UNIT_MUL[2:0];
          arith_op   = RGV_MUL_MULHSU;
        end
        6'b100111: begin
          arith_unit = RGV_UNIT_MUL[2:0];
          arith_op   = RGV_MUL_MULH;
        end
        6'b101101: begin
          arith_unit     = RGV_UNIT_MUL[2:0];
          arith_op       = RGV_MUL_MACC;
          arith_reads_vd = 1'b1;
        end
        6'b101111: begin
          arith_unit     = RGV_UNIT_MUL[2:0];
          arith_op       = RGV_MUL_NMSAC;
          arith_reads_vd = 1'b1;
        end
        6'b110000: begin
          arith_op     = RGV_ALU_WADDU;
          arith_wide_d = 1'b1;
        end
        6'b110001: begin
          arith_op     = RGV_ALU_WADD;
          arith_wide_d = 1'b1;
        end
        6'b110010: begin
          arith_op     = RGV_ALU_WSUBU;
          arith_wide_d = 1'b1;
        end
        6'b110011: begin
          arith_op     = RGV_ALU_WSUB;
          arith_wide_d = 1'b1;
        end
        6'b110100: begin
          arith_op       = RGV_ALU_WADDU;
          arith_wide_d   = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b110101: begin
          arith_op       = RGV_ALU_WADD;
          arith_wide_d   = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b110110: begin
          arith_op       = RGV_ALU_WSUBU;
          arith_wide_d   = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b110111: begin
          arith_op       = RGV_ALU_WSUB;
          arith_wide_d   = 1'b1;
          arith_wide_vs2 = 1'b1;
        end
        6'b111000: begin
          arith_unit   = RGV_UNIT_MUL[2:0];
          arith_op     = RGV_MUL_WMULU;
          arith_wide_d = 1'b1;
        end
        6'b111010: begin
          arith_unit   = RGV_UNIT_MUL[2:0];
          arith_op     = RGV_MUL_WMULSU;
          arith_wide_d = 1'b1;
        end
        6'b111011: begin
          arith_unit   = RGV_UNIT_MUL[2:0];
          arith_op     = RGV_MUL_WMUL;
          arith_wide_d = 1'b1;
        end
        default:   arith_known = 1'b0;
      endcase
    end
  end

  wire arith_form_ok = (form_v && arith_ok_v) || (form_x && arith_ok_x) || (form_i && arith_ok_i);
  wire arith_legal = (group_opi || group_opm) && arith_known && arith_form_ok && !arith_bad;

  // CONFIGURATION-SETTING FORMS
  wire vset_vli = !insn_i[31];
  wire vset_ivli = (insn_i[31:30] == 2'b11);
  wire vset_vl = (insn_i[31:25] == 7'b1000000);
  wire vset_legal = vset_vli || vset_ivli || vset_vl;
  wire [31:0] vset_raw = vset_vl ? rs2_i :
                         vset_ivli ? {22'd0, insn_i[29:20]} : {21'd0, insn_i[30:20]};
  wire [31:0] vset_avl = vset_ivli ? uimm5 : rs1_i;

  // fractional or reserved LMUL, SEW 64 or reserved SEW, any bit above vma
  wire vset_vill = (vset_raw[31:8] != 24'd0) || vset_raw[2] || vset_raw[5] || (vset_raw[4:3] == 2'b11);
  wire [RGV_VL_W-1:0] vset_vlmax = (10'd64 << vset_raw[1:0]) >> vset_raw[4:3];
  wire vset_avl_big = (vset_avl[31:RGV_VL_W] != 22'd0) || (vset_avl[RGV_VL_W-1:0] > vset_vlmax);
  wire [RGV_VL_W-1:0] vset_vl_avl = vset_vill ? {RGV_VL_W{1'b0}} :
                                    vset_avl_big ? vset_vlmax : vset_avl[RGV_VL_W-1:0];
  wire [31:0] vset_vtype = vset_vill ? 32'h8000_0000 : {24'd0, vset_raw[7:0]};
  wire vset_rs1_x0 = !vset_ivli && (field_vs1 == 5'd0);

  // CSR INSTRUCTIONS
  wire [11:0] csr_num = insn_i[31:20];
  wire csr_rw_only = (csr_num == RGV_CSR_VSTART) || (csr_num == RGV_CSR_VXSAT) ||
                     (csr_num == RGV_CSR_VXRM) || (csr_num == RGV_CSR_VCSR);
  wire csr_ro = (csr_num == RGV_CSR_VL) || (csr_num == RGV_CSR_VTYPE) || (csr_num == RGV_CSR_VLENB);
  wire csr_write = (funct3[1:0] == 2'b01) || (field_vs1 != 5'd0);
  wire csr_legal = (funct3[1:0] != 2'b00) && (csr_rw_only || (csr_ro && !csr_write));

  // MEMORY ACCESSES
  wire mem_width_ok = (funct3 == 3'b000) || (funct3 == 3'b101) || (funct3 == 3'b110);
  wire [1:0] mem_eew = (funct3 == 3'b101) ? RGV_SEW_16 : (funct3 == 3'b110) ? RGV_SEW_32 : RGV_SEW_8;
  wire [1:0] mem_mop_field = insn_i[27:26];
  wire mem_legal = mem_width_ok && (insn_i[31:28] == 4'd0) && (mem_mop_field != 2'b11) &&
                   ((mem_mop_field != 2'b00) || (field_vs2 == 5'd0));
  wire [1:0] mem_mop = (mem_mop_field == 2'b01) ? RGV_MOP_INDEXED :
                       (mem_mop_field == 2'b10) ? RGV_MOP_STRIDED : RGV_MOP_UNIT;

  // PREDECODE
  reg iq_illegal;
  reg [2:0] iq_unit;
  reg [5:0] iq_op;
  reg [1:0] iq_opnd;
  reg iq_vset;
  reg iq_csr;
  reg iq_uses_vs1;
  reg iq_uses_vs2;
  reg iq_reads_vd;
  reg iq_writes_vd;
  reg iq_wide_d;
  reg iq_wide_vs2;
  reg iq_mask_d;
  reg iq_single_d;
  reg iq_single_vs1;
  reg iq_single_vs2;
  reg iq_red;
  reg iq_slideup;
  reg iq_mem;
  reg [1:0] iq_mop;
  reg [1:0] iq_eew;
  reg iq_csr_sync;
  reg iq_csr_write;
  reg iq_vset_keep;
  reg iq_vset_max;
  reg [31:0] iq_scalar;
  reg [31:0] iq_rs2;

  always @(*) begin
    iq_illegal    = 1'b1;
    iq_unit       = RGV_UNIT_NONE[2:0];
    iq_op         = 6'd0;
    iq_opnd       = RGV_OPND_VV;
    iq_vset       = 1'b0;
    iq_csr        = 1'b0;
    iq_uses_vs1   = 1'b0;
    iq_uses_vs2   = 1'b0;
    iq_reads_vd   = 1'b0;
    iq_writes_vd  = 1'b0;
    iq_wide_d     = 1'b0;
    iq_wide_vs2   = 1'b0;
    iq_mask_d     = 1'b0;
    iq_single_d   = 1'b0;
    iq_single_vs1 = 1'b0;
    iq_single_vs2 = 1'b0;
    iq_red        = 1'b0;
    iq_slideup    = 1'b0;
    iq_mem        = 1'b0;
    iq_mop        = RGV_MOP_UNIT;
    iq_eew        = RGV_SEW_8;
    iq_csr_sync   = 1'b0;
    iq_csr_write  = 1'b0;
    iq_vset_keep  = 1'b0;
    iq_vset_max   = 1'b0;
    iq_scalar     = rs1_i;
    iq_rs2        = rs2_i;
    case (opcode)
      OPC_OPV: begin
        if (funct3 == F3_OPCFG) begin
          iq_illegal   = !vset_legal;
          iq_vset      = vset_legal;
          iq_vset_keep = vset_rs1_x0 && (field_vd == 5'd0);
          iq_vset_max  = vset_rs1_x0 && (field_vd != 5'd0);
          iq_scalar    = {22'd0, vset_vl_avl};
          iq_rs2       = vset_vtype;
        end else begin
          iq_illegal    = !arith_legal;
          iq_unit       = arith_unit;
          iq_op         = arith_op;
          iq_opnd       = form_v ? RGV_OPND_VV : form_x ? RGV_OPND_VX : RGV_OPND_VI;
          iq_uses_vs1   = form_v && !arith_no_vs1;
          iq_uses_vs2   = !arith_no_vs2;
          iq_reads_vd   = arith_reads_vd;
          iq_writes_vd  = !arith_no_vd;
          iq_wide_d     = arith_wide_d;
          iq_wide_vs2   = arith_wide_vs2;
          iq_mask_d     = arith_mask_d;
          iq_single_d   = arith_single_d;
          iq_single_vs1 = arith_red;
          iq_single_vs2 = arith_single_vs2;
          iq_red        = arith_red;
          iq_slideup    = arith_slideup;
          iq_scalar     = form_i ? (arith_uimm ? uimm5 : simm5) : rs1_i;
        end
      end
      OPC_LOAD_FP, OPC_STORE_FP: begin
        iq_illegal   = !mem_legal;
        iq_unit      = RGV_UNIT_LSU[2:0];
        iq_op        = (opcode == OPC_STORE_FP) ? RGV_LSU_STORE : RGV_LSU_LOAD;
        iq_opnd      = RGV_OPND_VX;
        iq_mem       = 1'b1;
        iq_mop       = mem_mop;
        iq_eew       = mem_eew;
        iq_uses_vs2  = (mem_mop == RGV_MOP_INDEXED);
        iq_writes_vd = (opcode == OPC_LOAD_FP);
        iq_reads_vd  = (opcode == OPC_STORE_FP);
      end
      OPC_SYSTEM: begin
        iq_illegal   = !csr_legal;
        iq_csr       = csr_legal;
        iq_csr_sync  = csr_rw_only;
        iq_csr_write = csr_write;
        iq_scalar    = funct3[2] ? uimm5 : rs1_i;
      end
      default: iq_illegal = 1'b1;
    endcase
  end

  assign illegal_o = iq_illegal;
  assign unit_o = iq_unit;
  assign op_o = iq_op;
  assign opnd_o = iq_opnd;
  assign vset_o = iq_vset;
  assign csr_o = iq_csr;
  assign uses_vs1_o = iq_uses_vs1;
  assign uses_vs2_o = iq_uses_vs2;
  assign reads_vd_o = iq_reads_vd;
  assign writes_vd_o = iq_writes_vd;
  assign wide_d_o = iq_wide_d;
  assign wide_vs2_o = iq_wide_vs2;
  assign mask_d_o = iq_mask_d;
  assign single_d_o = iq_single_d;
  assign single_vs1_o = iq_single_vs1;
  assign single_vs2_o = iq_single_vs2;
  assign red_o = iq_red;
  assign slideup_o = iq_slideup;
  assign mem_o = iq_mem;
  assign mop_o = iq_mop;
  assign eew_o = iq_eew;
  assign csr_sync_o = iq_csr_sync;
  assign csr_write_o = iq_csr_write;
  assign vset_keep_o = iq_vset_keep;
  assign vset_max_o = iq_vset_max;
  assign scalar_o = iq_scalar;
  assign rs2_o = iq_rs2;

endmodule
