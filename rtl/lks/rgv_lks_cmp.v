// Compare of the main core's delayed outputs with the shadow core's, both sides registered first.
`include "rgv_lks_widths.vh"

module rgv_lks_cmp (
    input wire                    clk_i,
    input wire                    rst_ni,
    input wire [`LKS_EPOCH_W-1:0] rec_epoch_i,

    // main core, D cycles late, with its handshakes and epoch in three copies each
    input wire [`LKS_COPIES*`LKS_EPOCH_W-1:0] main_epoch_i,  // copy C in bits C*LKS_EPOCH_W upwards
    input wire main_ireq_valid_i,
    input wire [`LKS_COPIES-1:0] main_ireq_fire_i,
    input wire [`LKS_XLEN-1:0] main_ireq_addr_i,
    input wire main_dreq_valid_i,
    input wire [`LKS_COPIES-1:0] main_dreq_fire_i,
    input wire [`LKS_XLEN-1:0] main_dreq_addr_i,
    input wire main_dreq_we_i,
    input wire [`LKS_BE_W-1:0] main_dreq_be_i,
    input wire [`LKS_XLEN-1:0] main_dreq_wdata_i,
    input wire main_rt_valid_i,
    input wire [`LKS_XLEN-1:0] main_rt_pc_i,
    input wire [`LKS_XLEN-1:0] main_rt_insn_i,
    input wire [`LKS_XLEN-1:0] main_rt_npc_i,
    input wire main_rt_rd_we_i,
    input wire [`LKS_REG_IDX_W-1:0] main_rt_rd_idx_i,
    input wire [`LKS_XLEN-1:0] main_rt_rd_val_i,
    input wire main_rt_csr_we_i,
    input wire [`LKS_CSR_ADDR_W-1:0] main_rt_csr_addr_i,
    input wire [`LKS_XLEN-1:0] main_rt_csr_val_i,
    input wire main_rt_store_i,
    input wire main_rt_trap_i,
    input wire [`LKS_XLEN-1:0] main_rt_cause_i,
    input wire [`LKS_XLEN-1:0] main_rt_tval_i,

    // shadow core, straight from its ports
    input wire                       shadow_ireq_valid_i,
    input wire [      `LKS_XLEN-1:0] shadow_ireq_addr_i,
    input wire                       shadow_dreq_valid_i,
    input wire [      `LKS_XLEN-1:0] shadow_dreq_addr_i,
    input wire                       shadow_dreq_we_i,
    input wire [      `LKS_BE_W-1:0] shadow_dreq_be_i,
    input wire [      `LKS_XLEN-1:0] shadow_dreq_wdata_i,
    input wire                       shadow_rt_valid_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_pc_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_insn_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_npc_i,
    input wire                       shadow_rt_rd_we_i,
    input wire [ `LKS_REG_IDX_W-1:0] shadow_rt_rd_idx_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_rd_val_i,
    input wire                       shadow_rt_csr_we_i,
    input wire [`LKS_CSR_ADDR_W-1:0] shadow_rt_csr_addr_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_csr_val_i,
    input wire                       shadow_rt_store_i,
    input wire                       shadow_rt_trap_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_cause_i,
    input wire [      `LKS_XLEN-1:0] shadow_rt_tval_i,

    // events of the current epoch
    output wire                       fetch_ev_o,
    output wire                       data_ev_o,
    output wire                       data_we_o,
    output wire                       retire_ev_o,
    output wire [      `LKS_XLEN-1:0] rt_pc_o,          // for the record of the last source only
    output wire                       rt_rd_we_o,
    output wire [ `LKS_REG_IDX_W-1:0] rt_rd_idx_o,
    output wire                       rt_csr_we_o,
    output wire [`LKS_CSR_ADDR_W-1:0] rt_csr_addr_o,
    output wire                       rt_store_o,
    output wire                       rt_trap_o,
    output wire [    `LKS_WORD_W-1:0] rt_pc_word_o,
    output wire [    `LKS_WORD_W-1:0] rt_npc_word_o,
    output wire [    `LKS_WORD_W-1:0] rt_rd_word_o,
    output wire [    `LKS_WORD_W-1:0] rt_csr_word_o,
    output wire [    `LKS_WORD_W-1:0] rt_cause_word_o,
    output wire [    `LKS_WORD_W-1:0] rt_tval_word_o,
    output wire                       mismatch_o,
    output wire [     `LKS_SRC_W-1:0] mismatch_src_o,
    output wire [      `LKS_XLEN-1:0] mismatch_addr_o
);

  `include "rgv_lks_defs.vh"

  localparam integer COPIES = LKS_COPIES;

  // RECORD LAYOUT
  // One retirement record as compared, in a fixed order so that both sides pack alike.
  localparam integer RT_W = 7 * LKS_XLEN + LKS_REG_IDX_W + LKS_CSR_ADDR_W + 4;
  localparam integer DATA_W = 2 * LKS_XLEN + LKS_BE_W + 1;

  // INPUT REGISTERS
  reg [COPIES*LKS_EPOCH_W-1:0] cmp_main_epoch_q;
  reg [COPIES-1:0] cmp_main_ifire_q;
  reg [COPIES-1:0] cmp_main_dfire_q;
  reg cmp_main_ivalid_q;
  reg cmp_main_dvalid_q;
  reg cmp_main_rvalid_q;
  reg [LKS_XLEN-1:0] cmp_main_iaddr_q;
  reg [DATA_W-1:0] cmp_main_data_q;
  reg [RT_W-1:0] cmp_main_rt_q;
  reg cmp_shadow_ivalid_q;
  reg cmp_shadow_dvalid_q;
  reg cmp_shadow_rvalid_q;
  reg [LKS_XLEN-1:0] cmp_shadow_iaddr_q;
  reg [DATA_W-1:0] cmp_shadow_data_q;
  reg [RT_W-1:0] cmp_shadow_rt_q;

  wire [DATA_W-1:0] cmp_main_data = {
    main_dreq_we_i, main_dreq_be_i, main_dreq_addr_i, main_dreq_wdata_i
  };
  wire [DATA_W-1:0] cmp_shadow_data = {
    shadow_dreq_we_i, shadow_dreq_be_i, shadow_dreq_addr_i, shadow_dreq_wdata_i
  };
  wire [RT_W-1:0] cmp_main_rt = {
    main_rt_rd_we_i,
    main_rt_csr_we_i,
    main_rt_store_i,
    main_rt_trap_i,
    main_rt_pc_i,
    main_rt_insn_i,
    main_rt_npc_i,
    main_rt_rd_idx_i,
    main_rt_rd_val_i,
    main_rt_csr_addr_i,
    main_rt_csr_val_i,
    main_rt_cause_i,
    main_rt_tval_i
  };
  wire [RT_W-1:0] cmp_shadow_rt = {
    shadow_rt_rd_we_i,
    shadow_rt_csr_we_i,
    shadow_rt_store_i,
    shadow_rt_trap_i,
    shadow_rt_pc_i,
    shadow_rt_insn_i,
    shadow_rt_npc_i,
    shadow_rt_rd_idx_i,
    shadow_rt_rd_val_i,
    shadow_rt_csr_addr_i,
    shadow_rt_csr_val_i,
    shadow_rt_cause_i,
    shadow_rt_tval_i
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_main_epoch_q <= {(COPIES * LKS_EPOCH_W) {1'b0}};
      cmp_main_ifire_q <= {COPIES{1'b0}};
      cmp_main_dfire_q <= {COPIES{1'b0}};
      cmp_main_ivalid_q <= 1'b0;
      cmp_main_dvalid_q <= 1'b0;
      cmp_main_rvalid_q <= 1'b0;
      cmp_main_iaddr_q <= {LKS_XLEN{1'b0}};
      cmp_main_data_q <= {DATA_W{1'b0}};
      cmp_main_rt_q <= {RT_W{1'b0}};
      cmp_shadow_ivalid_q <= 1'b0;
      cmp_shadow_dvalid_q <= 1'b0;
      cmp_shadow_rvalid_q <= 1'b0;
      cmp_shadow_iaddr_q <= {LKS_XLEN{1'b0}};
      cmp_shadow_data_q <= {DATA_W{1'b0}};
      cmp_shadow_rt_q <= {RT_W{1'b0}};
    end else begin
      cmp_main_epoch_q <= main_epoch_i;
      cmp_main_ifire_q <= main_ireq_fire_i;
      cmp_main_dfire_q <= main_dreq_fire_i;
      cmp_main_ivalid_q <= main_ireq_valid_i;
      cmp_main_dvalid_q <= main_dreq_valid_i;
      cmp_main_rvalid_q <= main_rt_valid_i;
      cmp_main_iaddr_q <= main_ireq_addr_i;
      cmp_main_data_q <= cmp_main_data;
      cmp_main_rt_q <= cmp_main_rt;
      cmp_shadow_ivalid_q <= shadow_ireq_valid_i;
      cmp_shadow_dvalid_q <= shadow_dreq_valid_i;
      cmp_shadow_rvalid_q <= shadow_rt_valid_i;
      cmp_shadow_iaddr_q <= shadow_ireq_addr_i;
      cmp_shadow_data_q <= cmp_shadow_data;
      cmp_shadow_rt_q <= cmp_shadow_rt;
    end
  end

  // FIELDS OF THE REGISTERED MAIN RECORD
  wire cmp_rd_we = cmp_main_rt_q[RT_W-1];
  wire cmp_csr_we = cmp_main_rt_q[RT_W-2];
  wire cmp_trap = cmp_main_rt_q[RT_W-4];
  wire cmp_dreq_we = cmp_main_data_q[DATA_W-1];
  wire [LKS_XLEN-1:0] cmp_dreq_addr = cmp_main_data_q[2*LKS_XLEN-1:LKS_XLEN];
  wire [LKS_XLEN-1:0] cmp_rt_pc = cmp_main_rt_q[RT_W-5-:LKS_XLEN];

  // Field masks of the record: the flags always, each payload under its enable.
  localparam integer TVAL_LSB = 0;
  localparam integer CAUSE_LSB = TVAL_LSB + LKS_XLEN;
  localparam integer CSR_LSB = CAUSE_LSB + LKS_XLEN;  // address and value
  localparam integer RD_LSB = CSR_LSB + LKS_CSR_ADDR_W + LKS_XLEN;  // index and value
  localparam integer BASE_LSB = RD_LSB + LKS_REG_IDX_W + LKS_XLEN;  // flags, pc, word, next pc
  localparam integer CSR_W = LKS_CSR_ADDR_W + LKS_XLEN;
  localparam integer RD_W = LKS_REG_IDX_W + LKS_XLEN;
  localparam integer TRAP_W = 2 * LKS_XLEN;

  // GROUP COMPARE
  wire [RT_W-1:0] cmp_rt_diff = cmp_main_rt_q ^ cmp_shadow_rt_q;
  wire [DATA_W-1:0] cmp_data_diff = cmp_main_data_q ^ cmp_shadow_data_q;

  wire cmp_rt_base_diff = |cmp_rt_diff[RT_W-1:BASE_LSB];
  wire cmp_rt_rd_diff = |cmp_rt_diff[RD_LSB+:RD_W];
  wire cmp_rt_csr_diff = |cmp_rt_diff[CSR_LSB+:CSR_W];
  wire cmp_rt_trap_diff = |cmp_rt_diff[TVAL_LSB+:TRAP_W];
  wire cmp_retire_payload_diff = cmp_rt_base_diff || (cmp_rd_we && cmp_rt_rd_diff)
      || (cmp_csr_we && cmp_rt_csr_diff) || (cmp_trap && cmp_rt_trap_diff);

  wire cmp_data_head_diff = |cmp_data_diff[DATA_W-1:LKS_XLEN];
  wire cmp_data_wdata_diff = |cmp_data_diff[LKS_XLEN-1:0];
  wire cmp_data_payload_diff = cmp_data_head_diff || (cmp_dreq_we && cmp_data_wdata_diff);

  wire cmp_fetch_differ = (cmp_main_ivalid_q != cmp_shadow_ivalid_q)
      || (cmp_main_ivalid_q && (cmp_main_iaddr_q != cmp_shadow_iaddr_q));
  wire cmp_data_differ = (cmp_main_dvalid_q != cmp_shadow_dvalid_q)
      || (cmp_main_dvalid_q && cmp_data_payload_diff);
  wire cmp_retire_differ = (cmp_main_rvalid_q != cmp_shadow_rvalid_q)
      || (cmp_main_rvalid_q && cmp_retire_payload_diff);

  // SOURCE AND ADDRESS
  // The lowest code wins when several groups differ in one cycle.
  reg [LKS_SRC_W-1:0] cmp_src;
  reg [LKS_XLEN-1:0] cmp_addr;
  always @* begin
    cmp_src  = LKS_SRC_NONE;
    cmp_addr = cmp_rt_pc;
    if (cmp_fetch_differ) begin
      cmp_src  = LKS_SRC_FETCH;
      cmp_addr = cmp_main_iaddr_q;
    end else if (cmp_data_differ) begin
      cmp_src  = LKS_SRC_DATA;
      cmp_addr = cmp_dreq_addr;
    end else if (cmp_retire_differ) begin
      cmp_src = LKS_SRC_RETIRE;
    end
  end

  // VOTED HANDSHAKES AND EPOCH
  function automatic vote;
    input [COPIES-1:0] copies;
    begin
      vote = (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
    end
  endfunction

  wire cmp_ifire = vote(cmp_main_ifire_q);
  wire cmp_dfire = vote(cmp_main_dfire_q);
  wire [LKS_EPOCH_W-1:0] cmp_epoch;
  genvar epoch_bit;
  generate
    for (epoch_bit = 0; epoch_bit < LKS_EPOCH_W; epoch_bit = epoch_bit + 1) begin : g_epoch
      assign cmp_epoch[epoch_bit] = vote(
          {
            cmp_main_epoch_q[2*LKS_EPOCH_W+epoch_bit],
            cmp_main_epoch_q[LKS_EPOCH_W+epoch_bit],
            cmp_main_epoch_q[epoch_bit]
          }
      );
    end
  endgenerate

  // RESULT CONTROL
  // Everything after the compare that decides what an event does is voted, and
  // the record's words are registered with their check bits. One upset here can
  // then neither make an event nor change what it writes.
  localparam integer EV_TRAP = 0;
  localparam integer EV_STORE = EV_TRAP + 1;
  localparam integer EV_CSR_ADDR = EV_STORE + 1;
  localparam integer EV_CSR_WE = EV_CSR_ADDR + LKS_CSR_ADDR_W;
  localparam integer EV_RD_IDX = EV_CSR_WE + 1;
  localparam integer EV_RD_WE = EV_RD_IDX + LKS_REG_IDX_W;
  localparam integer EV_SRC = EV_RD_WE + 1;
  localparam integer EV_MISMATCH = EV_SRC + LKS_SRC_W;
  localparam integer EV_RETIRE = EV_MISMATCH + 1;
  localparam integer EV_DATA_WE = EV_RETIRE + 1;
  localparam integer EV_DATA = EV_DATA_WE + 1;
  localparam integer EV_FETCH = EV_DATA + 1;
  localparam integer EV_EPOCH = EV_FETCH + 1;
  localparam integer EV_W = EV_EPOCH + LKS_EPOCH_W;

  wire [EV_W-1:0] cmp_event_d = {
    cmp_epoch,
    cmp_ifire && !cmp_fetch_differ,
    cmp_dfire && !cmp_data_differ,
    cmp_dreq_we,
    cmp_main_rvalid_q && !cmp_retire_differ,
    cmp_fetch_differ || cmp_data_differ || cmp_retire_differ,
    cmp_src,
    cmp_rd_we,
    cmp_main_rt_q[RD_LSB+LKS_XLEN+:LKS_REG_IDX_W],
    cmp_csr_we,
    cmp_main_rt_q[CSR_LSB+LKS_XLEN+:LKS_CSR_ADDR_W],
    cmp_main_rt_q[RT_W-3],
    cmp_trap
  };
  wire [EV_W-1:0] cmp_event;

  // The checkers compare the copies themselves, so the disagreement flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  rgv_lks_tmr #(
      .W(EV_W)
  ) u_event (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(cmp_event_d),
      .q_o(cmp_event),
      .differ_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESULT WORDS
  wire [LKS_WORD_W-1:0] cmp_pc_word;
  wire [LKS_WORD_W-1:0] cmp_npc_word;
  wire [LKS_WORD_W-1:0] cmp_rd_word;
  wire [LKS_WORD_W-1:0] cmp_csr_word;
  wire [LKS_WORD_W-1:0] cmp_cause_word;
  wire [LKS_WORD_W-1:0] cmp_tval_word;

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_pc (
      .data_i(cmp_rt_pc),
      .word_o(cmp_pc_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_npc (
      .data_i(cmp_main_rt_q[BASE_LSB+:LKS_XLEN]),
      .word_o(cmp_npc_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_rd (
      .data_i(cmp_main_rt_q[RD_LSB+:LKS_XLEN]),
      .word_o(cmp_rd_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_csr (
      .data_i(cmp_main_rt_q[CSR_LSB+:LKS_XLEN]),
      .word_o(cmp_csr_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_cause (
      .data_i(cmp_main_rt_q[CAUSE_LSB+:LKS_XLEN]),
      .word_o(cmp_cause_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_tval (
      .data_i(cmp_main_rt_q[TVAL_LSB+:LKS_XLEN]),
      .word_o(cmp_tval_word)
  );

  reg [LKS_WORD_W-1:0] cmp_pc_word_q;
  reg [LKS_WORD_W-1:0] cmp_npc_word_q;
  reg [LKS_WORD_W-1:0] cmp_rd_word_q;
  reg [LKS_WORD_W-1:0] cmp_csr_word_q;
  reg [LKS_WORD_W-1:0] cmp_cause_word_q;
  reg [LKS_WORD_W-1:0] cmp_tval_word_q;
  reg [  LKS_XLEN-1:0] cmp_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_pc_word_q <= {LKS_WORD_W{1'b0}};
      cmp_npc_word_q <= {LKS_WORD_W{1'b0}};
      cmp_rd_word_q <= {LKS_WORD_W{1'b0}};
      cmp_csr_word_q <= {LKS_WORD_W{1'b0}};
      cmp_cause_word_q <= {LKS_WORD_W{1'b0}};
      cmp_tval_word_q <= {LKS_WORD_W{1'b0}};
      cmp_addr_q <= {LKS_XLEN{1'b0}};
    end else begin
      cmp_pc_word_q <= cmp_pc_word;
      cmp_npc_word_q <= cmp_npc_word;
      cmp_rd_word_q <= cmp_rd_word;
      cmp_csr_word_q <= cmp_csr_word;
      cmp_cause_word_q <= cmp_cause_word;
      cmp_tval_word_q <= cmp_tval_word;
      cmp_addr_q <= cmp_addr;
    end
  end

  // EPOCH FILTER
  // The epoch can change at the edge that loads the result, so the filter sits after it.
  wire [LKS_EPOCH_W-1:0] cmp_ev_epoch = cmp_event[EV_EPOCH+:LKS_EPOCH_W];
  wire cmp_ev_mismatch = cmp_event[EV_MISMATCH];
  wire cmp_ev_retire = cmp_event[EV_RETIRE];
  wire cmp_current = cmp_ev_epoch == rec_epoch_i;

  assign fetch_ev_o = cmp_event[EV_FETCH] && cmp_current;
  assign data_ev_o = cmp_event[EV_DATA] && cmp_current;
  assign data_we_o = cmp_event[EV_DATA_WE];
  assign retire_ev_o = cmp_ev_retire && cmp_current;
  assign mismatch_o = cmp_ev_mismatch && cmp_current;
  assign mismatch_src_o = cmp_event[EV_SRC+:LKS_SRC_W];
  assign mismatch_addr_o = cmp_addr_q;

  // RECORD OF THE EVENT
  assign rt_rd_we_o = cmp_event[EV_RD_WE];
  assign rt_rd_idx_o = cmp_event[EV_RD_IDX+:LKS_REG_IDX_W];
  assign rt_csr_we_o = cmp_event[EV_CSR_WE];
  assign rt_csr_addr_o = cmp_event[EV_CSR_ADDR+:LKS_CSR_ADDR_W];
  assign rt_store_o = cmp_event[EV_STORE];
  assign rt_trap_o = cmp_event[EV_TRAP];
  assign rt_pc_o = cmp_pc_word_q[LKS_XLEN-1:0];
  assign rt_pc_word_o = cmp_pc_word_q;
  assign rt_npc_word_o = cmp_npc_word_q;
  assign rt_rd_word_o = cmp_rd_word_q;
  assign rt_csr_word_o = cmp_csr_word_q;
  assign rt_cause_word_o = cmp_cause_word_q;
  assign rt_tval_word_o = cmp_tval_word_q;

endmodule
