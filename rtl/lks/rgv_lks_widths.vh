// Port widths of the lockstep controller, included ahead of each module for its port list

`ifndef RGV_LKS_WIDTHS_VH
`define RGV_LKS_WIDTHS_VH

// GEOMETRY
`define LKS_XLEN 32
`define LKS_BE_W 4
`define LKS_WADDR_W 30  // word address, address bits 31:2
`define LKS_REG_IDX_W 5
`define LKS_CSR_ADDR_W 12
`define LKS_RS_ADDR_W 12  // restore write address, CSR or GPR index
`define LKS_WORD_W 39  // 32 data + 7 check bits

// COMPARE
`define LKS_COPIES 3  // voted copies of the delayed handshakes and epoch
`define LKS_EPOCH_W 2

// AXI AND CORE PORTS
`define LKS_AXI_ID_W 1
`define LKS_SLOT_W 2  // request slot of a core port

// STORE BUFFER
`define LKS_STB_DEPTH 8
`define LKS_STB_CNT_W 4  // 0 to 8
`define LKS_LOOKUP_W 2

// GOLDEN STATE AND RECOVERY
`define LKS_GOLD_IDX_W 6
`define LKS_STATE_W 2
`define LKS_SRC_W 3
`define LKS_FATAL_W 3
`define LKS_RETRY_W 4

// REGISTERS
`define LKS_APB_ADDR_W 12

`endif
