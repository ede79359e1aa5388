// Lockstep controller shared constants, included inside each module body
`include "rgv_lks_widths.vh"

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// GEOMETRY
localparam integer LKS_DELAY = 2;  // D, shadow behind main in cycles
localparam integer LKS_XLEN = `LKS_XLEN;
localparam integer LKS_BE_W = `LKS_BE_W;
localparam integer LKS_WADDR_W = `LKS_WADDR_W;
localparam integer LKS_REG_IDX_W = `LKS_REG_IDX_W;
localparam integer LKS_CSR_ADDR_W = `LKS_CSR_ADDR_W;
localparam integer LKS_RS_ADDR_W = `LKS_RS_ADDR_W;
localparam integer LKS_IRQ_W = 3;  // external, timer, software
localparam integer LKS_IRQ_EXT = 0;
localparam integer LKS_IRQ_TIMER = 1;
localparam integer LKS_IRQ_SOFT = 2;

// COMPARE
localparam integer LKS_COPIES = `LKS_COPIES;
localparam integer LKS_EPOCH_W = `LKS_EPOCH_W;

// SECDED WORDS
localparam integer LKS_ECC_W = 7;
localparam integer LKS_WORD_W = `LKS_WORD_W;
localparam integer LKS_SADDR_DATA_W = 34;  // store address word: {byte enables, word address}
localparam integer LKS_SADDR_W = 41;  // 34 + 7 check bits

// OUTSTANDING LIMITS
localparam integer LKS_PORT_OUTSTANDING = 4;  // per core port, acceptance to response
localparam integer LKS_PORT_WAITING = 2;  // per core port, waiting for AR
localparam integer LKS_RD_OUTSTANDING = 8;
localparam integer LKS_WR_OUTSTANDING = 4;
localparam integer LKS_OUT_CNT_W = 4;  // 0 to 8

// AXI
localparam integer LKS_AXI_ID_W = `LKS_AXI_ID_W;
localparam integer LKS_SLOT_W = `LKS_SLOT_W;
localparam integer LKS_AXI_ID_FETCH = 0;
localparam integer LKS_AXI_ID_DATA = 1;
localparam integer LKS_AXI_ID_WRITE = 0;
localparam [2:0] LKS_AXI_SIZE_WORD = 3'd2;
localparam [1:0] LKS_AXI_BURST_INCR = 2'b01;
localparam [2:0] LKS_AXI_PROT_FETCH = 3'b100;
localparam [2:0] LKS_AXI_PROT_DATA = 3'b000;
localparam [1:0] LKS_AXI_RESP_OKAY = 2'b00;
localparam [1:0] LKS_AXI_RESP_SLVERR = 2'b10;
localparam [1:0] LKS_AXI_RESP_DECERR = 2'b11;

// STORE BUFFER
localparam integer LKS_STB_DEPTH = `LKS_STB_DEPTH;
localparam integer LKS_STB_IDX_W = 3;
localparam integer LKS_STB_CNT_W = `LKS_STB_CNT_W;
localparam [2:0] LKS_STB_FREE = 3'd0;
localparam [2:0] LKS_STB_PENDING = 3'd1;
localparam [2:0] LKS_STB_CONFIRMED = 3'd2;
localparam [2:0] LKS_STB_COMMITTED = 3'd3;
localparam [2:0] LKS_STB_SENT = 3'd4;
localparam integer LKS_STB_STATE_W = 3;

// LOOKUP RESULT
localparam [1:0] LKS_LOOKUP_MISS = 2'd0;
localparam [1:0] LKS_LOOKUP_FORWARD = 2'd1;
localparam [1:0] LKS_LOOKUP_PARTIAL = 2'd2;
localparam integer LKS_LOOKUP_W = `LKS_LOOKUP_W;

// GOLDEN STATE
// words 0 to 30 hold x1 to x31, then the listed CSRs in restore order, then the next pc
localparam integer LKS_GOLD_WORDS = 41;
localparam integer LKS_GOLD_IDX_W = `LKS_GOLD_IDX_W;
localparam integer LKS_GOLD_GPRS = 31;
localparam integer LKS_GOLD_CSRS = 9;
localparam integer LKS_GOLD_MSTATUS = 31;
localparam integer LKS_GOLD_MIE = 32;
localparam integer LKS_GOLD_MTVEC = 33;
localparam integer LKS_GOLD_MSCRATCH = 34;
localparam integer LKS_GOLD_MEPC = 35;
localparam integer LKS_GOLD_MCAUSE = 36;
localparam integer LKS_GOLD_MTVAL = 37;
localparam integer LKS_GOLD_MINSTRET = 38;
localparam integer LKS_GOLD_MINSTRETH = 39;
localparam integer LKS_GOLD_NPC = 40;
localparam integer LKS_RESTORE_WRITES = 40;  // every word but the next pc

// CSR NUMBERS
localparam [11:0] LKS_CSR_MSTATUS = 12'h300;
localparam [11:0] LKS_CSR_MIE = 12'h304;
localparam [11:0] LKS_CSR_MTVEC = 12'h305;
localparam [11:0] LKS_CSR_MSCRATCH = 12'h340;
localparam [11:0] LKS_CSR_MEPC = 12'h341;
localparam [11:0] LKS_CSR_MCAUSE = 12'h342;
localparam [11:0] LKS_CSR_MTVAL = 12'h343;
localparam [11:0] LKS_CSR_MINSTRET = 12'hB02;
localparam [11:0] LKS_CSR_MINSTRETH = 12'hB82;
localparam [31:0] LKS_MSTATUS_RESET = 32'h0000_1800;

// RECOVERY
localparam [1:0] LKS_STATE_RUN = 2'd0;
localparam [1:0] LKS_STATE_RESTORE = 2'd1;
localparam [1:0] LKS_STATE_FATAL = 2'd2;
localparam integer LKS_STATE_W = `LKS_STATE_W;

// rollback sources
localparam [2:0] LKS_SRC_NONE = 3'd0;
localparam [2:0] LKS_SRC_FETCH = 3'd1;
localparam [2:0] LKS_SRC_DATA = 3'd2;
localparam [2:0] LKS_SRC_RETIRE = 3'd3;
localparam [2:0] LKS_SRC_STORE_ORDER = 3'd4;
localparam [2:0] LKS_SRC_PARITY = 3'd5;
localparam [2:0] LKS_SRC_FORCED = 3'd6;
localparam integer LKS_SRC_W = `LKS_SRC_W;

// fatal causes
localparam [2:0] LKS_FATAL_NONE = 3'd0;
localparam [2:0] LKS_FATAL_RETRY = 3'd1;
localparam [2:0] LKS_FATAL_GOLDEN = 3'd2;
localparam [2:0] LKS_FATAL_STB = 3'd3;
localparam [2:0] LKS_FATAL_IO_LOST = 3'd4;
localparam integer LKS_FATAL_W = `LKS_FATAL_W;

localparam integer LKS_RETRY_W = `LKS_RETRY_W;
localparam [3:0] LKS_RETRY_LIMIT_RESET = 4'd3;

// REGISTERS
localparam integer LKS_APB_ADDR_W = `LKS_APB_ADDR_W;
localparam [31:0] LKS_ID_VALUE = 32'h4C4B_5301;
localparam [11:0] LKS_REG_ID = 12'h000;
localparam [11:0] LKS_REG_CTRL = 12'h004;
localparam [11:0] LKS_REG_STATUS = 12'h008;
localparam [11:0] LKS_REG_RETRY_LIMIT = 12'h00C;
localparam [11:0] LKS_REG_IO_BASE = 12'h010;
localparam [11:0] LKS_REG_IO_MASK = 12'h014;
localparam [11:0] LKS_REG_IRQ_STATUS = 12'h018;
localparam [11:0] LKS_REG_IRQ_ENABLE = 12'h01C;
localparam [11:0] LKS_REG_CNT_FETCH = 12'h020;
localparam [11:0] LKS_REG_CNT_DATA = 12'h024;
localparam [11:0] LKS_REG_CNT_RETIRE = 12'h028;
localparam [11:0] LKS_REG_CNT_ROLLBACK = 12'h02C;
localparam [11:0] LKS_REG_CNT_CORRECTED = 12'h030;
localparam [11:0] LKS_REG_CNT_BUS_ERROR = 12'h034;
localparam [11:0] LKS_REG_MISMATCH_ADDR = 12'h038;
localparam [11:0] LKS_REG_MISMATCH_INFO = 12'h03C;
localparam [11:0] LKS_REG_BUS_ERROR_ADDR = 12'h040;
localparam [11:0] LKS_REG_BUS_ERROR_INFO = 12'h044;
localparam [11:0] LKS_REG_FATAL_INFO = 12'h048;

localparam integer LKS_CTRL_FORCE = 0;
localparam integer LKS_CTRL_IO_EN = 1;
localparam integer LKS_IRQ_ROLLBACK = 0;
localparam integer LKS_IRQ_CORRECTED = 1;
localparam integer LKS_IRQ_BUS_ERROR = 2;
localparam integer LKS_IRQ_FATAL = 3;
localparam integer LKS_IRQ_EVENTS = 4;

/* verilator lint_on UNUSEDPARAM */
