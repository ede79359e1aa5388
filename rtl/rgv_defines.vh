// Raglan-VPU shared constants, included inside each module body
`include "rgv_widths.vh"

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// GEOMETRY
localparam integer RGV_VLEN = `RGV_VLEN;
localparam integer RGV_ELEN = `RGV_ELEN;
localparam integer RGV_LANES = `RGV_LANES;
localparam integer RGV_LANE_W = 32;
localparam integer RGV_EG_W = `RGV_EG_W;
localparam integer RGV_EG_BYTES = `RGV_EG_BYTES;
localparam integer RGV_NREG = `RGV_NREG;
localparam integer RGV_REG_W = `RGV_REG_W;
localparam integer RGV_EGS = `RGV_EGS;
localparam integer RGV_EGS_W = 2;
localparam integer RGV_NEG = `RGV_NEG;
localparam integer RGV_EGA_W = `RGV_EGA_W;
localparam integer RGV_GROUP_EGS = 32;  // element groups in an LMUL 8 group
localparam integer RGV_GEG_W = `RGV_GEG_W;
localparam integer RGV_EIDX_W = `RGV_EIDX_W;
localparam integer RGV_ECNT_W = `RGV_ECNT_W;
localparam integer RGV_ECC_W = 7;
localparam integer RGV_WORD_W = `RGV_WORD_W;
localparam integer RGV_VL_W = `RGV_VL_W;
localparam integer RGV_VSTART_W = `RGV_VSTART_W;
localparam integer RGV_XLEN = `RGV_XLEN;
localparam integer RGV_INSN_W = `RGV_INSN_W;
localparam integer RGV_RAW_EG_W = RGV_LANES * RGV_WORD_W;  // one EG with its check bits

// QUEUE AND REORDER BUFFER
localparam integer RGV_IQ_DEPTH = 8;
localparam integer RGV_ROB_DEPTH = `RGV_ROB_DEPTH;
localparam integer RGV_ROB_W = `RGV_ROB_W;
localparam integer RGV_TAG_W = `RGV_TAG_W;

// UNDO LOG
localparam integer RGV_UL_DEPTH = 32;
localparam integer RGV_UL_W = `RGV_UL_W;

// REGISTER FILE PORTS
localparam integer RGV_NRD = `RGV_NRD;
localparam integer RGV_NWR = `RGV_NWR;
localparam integer RGV_CLEAR_CYCLES = 64;
localparam integer RGV_RD_ADDRS_W = `RGV_RD_ADDRS_W;
localparam integer RGV_OPNDS_W = `RGV_OPNDS_W;

// EXECUTION UNITS
localparam integer RGV_NUNIT = `RGV_NUNIT;
localparam integer RGV_UNIT_W = `RGV_UNIT_W;
localparam integer RGV_UNIT_ALU0 = 0;
localparam integer RGV_UNIT_ALU1 = 1;
localparam integer RGV_UNIT_MUL = 2;
localparam integer RGV_UNIT_RDP = 3;
localparam integer RGV_UNIT_LSU = 4;
localparam integer RGV_UNIT_NONE = 7;  // completes at dispatch

// grant to write-back, in cycles
localparam integer RGV_LAT_ALU = 3;
localparam integer RGV_LAT_MUL = 5;
localparam integer RGV_LAT_RDP = 3;
localparam integer RGV_LAT_LSU = 3;
localparam integer RGV_LAT_MAX = 5;

// operand slots of a micro-op
localparam integer RGV_SLOT_VS2 = 0;
localparam integer RGV_SLOT_VS1 = 1;
localparam integer RGV_SLOT_VD = 2;

// operand groups in ds_chk
localparam integer RGV_CHK_W = `RGV_CHK_W;
localparam integer RGV_CHK_VS2 = 0;
localparam integer RGV_CHK_VS1 = 1;
localparam integer RGV_CHK_VD = 2;
localparam integer RGV_CHK_V0 = 3;

// VTYPE FIELDS
localparam integer RGV_VTYPE_W = `RGV_VTYPE_W;
localparam integer RGV_SEW_W = `RGV_SEW_W;
localparam integer RGV_LMUL_W = `RGV_LMUL_W;
localparam integer RGV_VXRM_W = `RGV_VXRM_W;
localparam [1:0] RGV_SEW_8 = 2'd0;
localparam [1:0] RGV_SEW_16 = 2'd1;
localparam [1:0] RGV_SEW_32 = 2'd2;
localparam [1:0] RGV_LMUL_1 = 2'd0;
localparam [1:0] RGV_LMUL_2 = 2'd1;
localparam [1:0] RGV_LMUL_4 = 2'd2;
localparam [1:0] RGV_LMUL_8 = 2'd3;

// fixed-point rounding modes
localparam [1:0] RGV_VXRM_RNU = 2'd0;
localparam [1:0] RGV_VXRM_RNE = 2'd1;
localparam [1:0] RGV_VXRM_RDN = 2'd2;
localparam [1:0] RGV_VXRM_ROD = 2'd3;

// OPERAND FORMS
localparam integer RGV_OPND_W = `RGV_OPND_W;
localparam [1:0] RGV_OPND_VV = 2'd0;
localparam [1:0] RGV_OPND_VX = 2'd1;
localparam [1:0] RGV_OPND_VI = 2'd2;

// ALU OPERATIONS
localparam integer RGV_OP_W = `RGV_OP_W;
localparam [5:0] RGV_ALU_ADD = 6'd0;
localparam [5:0] RGV_ALU_SUB = 6'd1;
localparam [5:0] RGV_ALU_RSUB = 6'd2;
localparam [5:0] RGV_ALU_AND = 6'd3;
localparam [5:0] RGV_ALU_OR = 6'd4;
localparam [5:0] RGV_ALU_XOR = 6'd5;
localparam [5:0] RGV_ALU_SLL = 6'd6;
localparam [5:0] RGV_ALU_SRL = 6'd7;
localparam [5:0] RGV_ALU_SRA = 6'd8;
localparam [5:0] RGV_ALU_MINU = 6'd9;
localparam [5:0] RGV_ALU_MIN = 6'd10;
localparam [5:0] RGV_ALU_MAXU = 6'd11;
localparam [5:0] RGV_ALU_MAX = 6'd12;
localparam [5:0] RGV_ALU_MERGE = 6'd13;  // vmerge, or vmv.v when unmasked
localparam [5:0] RGV_ALU_SADDU = 6'd14;
localparam [5:0] RGV_ALU_SADD = 6'd15;
localparam [5:0] RGV_ALU_SSUBU = 6'd16;
localparam [5:0] RGV_ALU_SSUB = 6'd17;
localparam [5:0] RGV_ALU_AADDU = 6'd18;
localparam [5:0] RGV_ALU_AADD = 6'd19;
localparam [5:0] RGV_ALU_ASUBU = 6'd20;
localparam [5:0] RGV_ALU_ASUB = 6'd21;
localparam [5:0] RGV_ALU_WADDU = 6'd22;
localparam [5:0] RGV_ALU_WADD = 6'd23;
localparam [5:0] RGV_ALU_WSUBU = 6'd24;
localparam [5:0] RGV_ALU_WSUB = 6'd25;
localparam [5:0] RGV_ALU_NSRL = 6'd26;
localparam [5:0] RGV_ALU_NSRA = 6'd27;
localparam [5:0] RGV_ALU_NCLIPU = 6'd28;
localparam [5:0] RGV_ALU_NCLIP = 6'd29;
localparam [5:0] RGV_ALU_MSEQ = 6'd32;
localparam [5:0] RGV_ALU_MSNE = 6'd33;
localparam [5:0] RGV_ALU_MSLTU = 6'd34;
localparam [5:0] RGV_ALU_MSLT = 6'd35;
localparam [5:0] RGV_ALU_MSLEU = 6'd36;
localparam [5:0] RGV_ALU_MSLE = 6'd37;
localparam [5:0] RGV_ALU_MSGTU = 6'd38;
localparam [5:0] RGV_ALU_MSGT = 6'd39;

// MULTIPLY OPERATIONS
localparam [5:0] RGV_MUL_MUL = 6'd0;
localparam [5:0] RGV_MUL_MULH = 6'd1;
localparam [5:0] RGV_MUL_MULHU = 6'd2;
localparam [5:0] RGV_MUL_MULHSU = 6'd3;
localparam [5:0] RGV_MUL_WMUL = 6'd4;
localparam [5:0] RGV_MUL_WMULU = 6'd5;
localparam [5:0] RGV_MUL_WMULSU = 6'd6;
localparam [5:0] RGV_MUL_MACC = 6'd7;
localparam [5:0] RGV_MUL_NMSAC = 6'd8;
localparam [5:0] RGV_MUL_SMUL = 6'd9;

// REDUCTION AND PERMUTE OPERATIONS
localparam [5:0] RGV_RDP_REDSUM = 6'd0;
localparam [5:0] RGV_RDP_REDMAXU = 6'd1;
localparam [5:0] RGV_RDP_REDMAX = 6'd2;
localparam [5:0] RGV_RDP_REDMINU = 6'd3;
localparam [5:0] RGV_RDP_REDMIN = 6'd4;
localparam [5:0] RGV_RDP_WREDSUMU = 6'd5;
localparam [5:0] RGV_RDP_WREDSUM = 6'd6;
localparam [5:0] RGV_RDP_SLIDEUP = 6'd7;
localparam [5:0] RGV_RDP_SLIDEDOWN = 6'd8;
localparam [5:0] RGV_RDP_MVXS = 6'd9;
localparam [5:0] RGV_RDP_MVSX = 6'd10;
localparam integer RGV_RDP_FN_W = `RGV_RDP_FN_W;

// LOAD-STORE OPERATIONS
localparam [5:0] RGV_LSU_LOAD = 6'd0;
localparam [5:0] RGV_LSU_STORE = 6'd1;
localparam integer RGV_MOP_W = `RGV_MOP_W;
localparam integer RGV_EEW_W = `RGV_EEW_W;
localparam [1:0] RGV_MOP_UNIT = 2'd0;
localparam [1:0] RGV_MOP_INDEXED = 2'd1;
localparam [1:0] RGV_MOP_STRIDED = 2'd2;

// AXI4 MANAGER
localparam integer RGV_AXI_ID_W = `RGV_AXI_ID_W;
localparam integer RGV_AXI_ADDR_W = `RGV_AXI_ADDR_W;
localparam integer RGV_AXI_LEN_W = `RGV_AXI_LEN_W;
localparam integer RGV_AXI_SIZE_W = `RGV_AXI_SIZE_W;
localparam integer RGV_AXI_BURST_W = `RGV_AXI_BURST_W;
localparam integer RGV_AXI_DATA_W = `RGV_AXI_DATA_W;
localparam integer RGV_AXI_STRB_W = `RGV_AXI_STRB_W;
localparam integer RGV_AXI_RESP_W = `RGV_AXI_RESP_W;

// TRAP CAUSES
localparam integer RGV_CAUSE_W = `RGV_CAUSE_W;
localparam [4:0] RGV_CAUSE_ILLEGAL = 5'd2;
localparam [4:0] RGV_CAUSE_LOAD_MISALIGNED = 5'd4;
localparam [4:0] RGV_CAUSE_LOAD_ACCESS = 5'd5;
localparam [4:0] RGV_CAUSE_STORE_MISALIGNED = 5'd6;
localparam [4:0] RGV_CAUSE_STORE_ACCESS = 5'd7;
localparam [4:0] RGV_CAUSE_VRF_UNCORRECTABLE = 5'd24;
localparam [4:0] RGV_CAUSE_CTRL_UNCORRECTABLE = 5'd25;

// CSR NUMBERS
localparam integer RGV_CSR_NUM_W = `RGV_CSR_NUM_W;
localparam [11:0] RGV_CSR_VSTART = 12'h008;
localparam [11:0] RGV_CSR_VXSAT = 12'h009;
localparam [11:0] RGV_CSR_VXRM = 12'h00A;
localparam [11:0] RGV_CSR_VCSR = 12'h00F;
localparam [11:0] RGV_CSR_VL = 12'hC20;
localparam [11:0] RGV_CSR_VTYPE = 12'hC21;
localparam [11:0] RGV_CSR_VLENB = 12'hC22;


/* verilator lint_on UNUSEDPARAM */
