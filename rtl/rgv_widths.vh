// Port widths of Raglan-VPU, included ahead of each module for its port list

`ifndef RGV_WIDTHS_VH
`define RGV_WIDTHS_VH

// GEOMETRY
`define RGV_VLEN 512
`define RGV_ELEN 32
`define RGV_LANES 4
`define RGV_EG_W 128  // one element group, all lanes
`define RGV_EG_BYTES 16
`define RGV_NREG 32
`define RGV_REG_W 5
`define RGV_EGS 4  // element groups per register
`define RGV_NEG 128  // element groups in the file
`define RGV_EGA_W 7  // {register, element group}
`define RGV_GEG_W 5  // element group within an LMUL 8 group
`define RGV_EIDX_W 4  // element within an element group at SEW 8
`define RGV_ECNT_W 5  // element count or byte shift in an element group, 0 to 16
`define RGV_WORD_W 39  // 32 data + 7 check bits
`define RGV_VL_W 10  // 0 to 512
`define RGV_VSTART_W 9
`define RGV_XLEN 32
`define RGV_INSN_W 32

// QUEUE AND REORDER BUFFER
`define RGV_ROB_DEPTH 8
`define RGV_ROB_W 3
`define RGV_TAG_W 3

// UNDO LOG
`define RGV_UL_W 6  // occupancy, 0 to 32

// REGISTER FILE PORTS
`define RGV_NRD 3  // operand read ports
`define RGV_NWR 2  // read-modify-write ports
`define RGV_RD_ADDRS_W (`RGV_NRD * `RGV_EGA_W)  // EG addresses of the operand slots
`define RGV_OPNDS_W (`RGV_NRD * `RGV_EG_W)  // operand slots of a micro-op

// EXECUTION UNITS
`define RGV_NUNIT 5
`define RGV_UNIT_W 3
`define RGV_CHK_W 4

// VTYPE FIELDS
`define RGV_VTYPE_W 9  // vill and vtype bits 7:0
`define RGV_SEW_W 2
`define RGV_LMUL_W 2
`define RGV_VXRM_W 2

// OPERAND FORMS
`define RGV_OPND_W 2

// ALU OPERATIONS
`define RGV_OP_W 6

// REDUCTION AND PERMUTE OPERATIONS
`define RGV_RDP_FN_W 3  // reduction function bits: signed, max, sum

// LOAD-STORE OPERATIONS
`define RGV_MOP_W 2
`define RGV_EEW_W 2

// AXI4 MANAGER
`define RGV_AXI_ID_W 4
`define RGV_AXI_ADDR_W 32
`define RGV_AXI_LEN_W 8
`define RGV_AXI_SIZE_W 3
`define RGV_AXI_BURST_W 2
`define RGV_AXI_DATA_W 128
`define RGV_AXI_STRB_W 16
`define RGV_AXI_RESP_W 2

// TRAP CAUSES
`define RGV_CAUSE_W 5

// CSR NUMBERS
`define RGV_CSR_NUM_W 12

// WAR RECORDS AND POSITIONS OF THE ALIGNED UNITS
`define RGV_NAL 3  // aligned units: ALU 0, ALU 1, multiply
`define RGV_POS_W (`RGV_GEG_W + 1)  // published position, 0 to 32
`define RGV_OWN_W 2  // generation count

`endif
