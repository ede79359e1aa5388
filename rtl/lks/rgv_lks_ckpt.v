// Golden state: the architectural state after the last equal retirement, in SECDED words.
`include "rgv_lks_widths.vh"

module rgv_lks_ckpt (
    input wire clk_i,
    input wire rst_ni,
    input wire boot_i,  // first cycle after reset: load the boot address as next pc
    input wire [`LKS_XLEN-1:0] boot_addr_i,

    // retirement event and its record, the values already with their check bits
    input wire                       run_i,
    input wire                       retire_ev_i,
    input wire                       src_any_i,
    input wire                       rt_rd_we_i,
    input wire [ `LKS_REG_IDX_W-1:0] rt_rd_idx_i,
    input wire                       rt_csr_we_i,
    input wire [`LKS_CSR_ADDR_W-1:0] rt_csr_addr_i,
    input wire                       rt_trap_i,
    input wire [    `LKS_WORD_W-1:0] rt_pc_word_i,
    input wire [    `LKS_WORD_W-1:0] rt_npc_word_i,
    input wire [    `LKS_WORD_W-1:0] rt_rd_word_i,
    input wire [    `LKS_WORD_W-1:0] rt_csr_word_i,
    input wire [    `LKS_WORD_W-1:0] rt_cause_word_i,
    input wire [    `LKS_WORD_W-1:0] rt_tval_word_i,

    // restore read, answered in the next cycle
    input  wire                       rd_valid_i,
    input  wire [`LKS_GOLD_IDX_W-1:0] rd_idx_i,
    output wire [      `LKS_XLEN-1:0] rd_data_o,

    output wire [`LKS_XLEN-1:0] npc_o,
    output wire                 ue_o,
    output wire                 corrected_o
);

  `include "rgv_lks_defs.vh"

  // Check bits of the mstatus reset value, from the code of the upset protection rules.
  localparam [LKS_ECC_W-1:0] MSTATUS_RESET_ECC = 7'b000_0011;
  localparam [LKS_WORD_W-1:0] MSTATUS_RESET_WORD = {MSTATUS_RESET_ECC, LKS_MSTATUS_RESET};
  localparam [LKS_GOLD_IDX_W-1:0] LAST_WORD = LKS_GOLD_NPC[LKS_GOLD_IDX_W-1:0];
  localparam integer PEND_W = 2;  // minstret increments held back by a corrected word

  // Read ports index a power-of-two array, and the slots past the last word read as zero.
  localparam integer SLOTS = 1 << LKS_GOLD_IDX_W;
  wire [LKS_WORD_W-1:0] word[0:SLOTS-1];

  genvar spare;
  generate
    for (spare = LKS_GOLD_WORDS; spare < SLOTS; spare = spare + 1) begin : g_spare
      assign word[spare] = {LKS_WORD_W{1'b0}};
    end
  endgenerate

  // EVENT DECODE
  wire ckpt_write = retire_ev_i && !src_any_i && run_i;
  wire ckpt_rd_write = ckpt_write && rt_rd_we_i;
  wire ckpt_csr_write = ckpt_write && rt_csr_we_i;
  wire ckpt_trap_write = ckpt_write && rt_trap_i;
  wire ckpt_csr_minstret = rt_csr_addr_i == LKS_CSR_MINSTRET;
  wire ckpt_csr_minstreth = rt_csr_addr_i == LKS_CSR_MINSTRETH;
  wire ckpt_count = ckpt_write && !rt_trap_i
      && !(rt_csr_we_i && (ckpt_csr_minstret || ckpt_csr_minstreth));

  function automatic [LKS_CSR_ADDR_W-1:0] csr_of_word;
    input integer index;
    begin
      case (index)
        LKS_GOLD_MSTATUS: csr_of_word = LKS_CSR_MSTATUS;
        LKS_GOLD_MIE: csr_of_word = LKS_CSR_MIE;
        LKS_GOLD_MTVEC: csr_of_word = LKS_CSR_MTVEC;
        LKS_GOLD_MSCRATCH: csr_of_word = LKS_CSR_MSCRATCH;
        LKS_GOLD_MEPC: csr_of_word = LKS_CSR_MEPC;
        LKS_GOLD_MCAUSE: csr_of_word = LKS_CSR_MCAUSE;
        LKS_GOLD_MTVAL: csr_of_word = LKS_CSR_MTVAL;
        LKS_GOLD_MINSTRET: csr_of_word = LKS_CSR_MINSTRET;
        default: csr_of_word = LKS_CSR_MINSTRETH;
      endcase
    end
  endfunction

  // BOOT ADDRESS
  wire [LKS_WORD_W-1:0] ckpt_boot_word;

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_boot (
      .data_i(boot_addr_i),
      .word_o(ckpt_boot_word)
  );

  // MINSTRET
  // The 64-bit count is incremented from the stored bits, so that the decoder is
  // not in the loop. A checker runs beside it: when either word fails it, both
  // words are rewritten corrected instead, and the increments of that cycle are
  // held back in a voted count and added in a later cycle.
  wire [LKS_XLEN-1:0] ckpt_lo_fixed;
  wire [LKS_XLEN-1:0] ckpt_hi_fixed;
  wire ckpt_lo_single;
  wire ckpt_lo_double;
  wire ckpt_hi_single;
  wire ckpt_hi_double;

  rgv_lks_secded_dec #(
      .DATA_W(LKS_XLEN)
  ) u_dec_lo (
      .word_i  (word[LKS_GOLD_MINSTRET]),
      .data_o  (ckpt_lo_fixed),
      .single_o(ckpt_lo_single),
      .double_o(ckpt_lo_double)
  );

  rgv_lks_secded_dec #(
      .DATA_W(LKS_XLEN)
  ) u_dec_hi (
      .word_i  (word[LKS_GOLD_MINSTRETH]),
      .data_o  (ckpt_hi_fixed),
      .single_o(ckpt_hi_single),
      .double_o(ckpt_hi_double)
  );

  wire [PEND_W-1:0] ckpt_pend;
  wire ckpt_count_bad = ckpt_lo_single || ckpt_lo_double || ckpt_hi_single || ckpt_hi_double;
  wire ckpt_set_lo = ckpt_csr_write && ckpt_csr_minstret;
  wire ckpt_set_hi = ckpt_csr_write && ckpt_csr_minstreth;
  // A word with two flipped bits is left alone for the scrub or a restore read to
  // report, since its corrected value would be wrong.
  wire ckpt_count_double = ckpt_lo_double || ckpt_hi_double;
  wire ckpt_count_write = (ckpt_pend != {PEND_W{1'b0}} || ckpt_count || ckpt_set_lo || ckpt_set_hi)
      && !ckpt_count_double;

  // The count of this cycle's event arrives late, so both sums are built from the
  // stored words and the held count, encoded, and only then selected by it.
  wire [2*LKS_XLEN-1:0] ckpt_count_raw = {
    word[LKS_GOLD_MINSTRETH][LKS_XLEN-1:0], word[LKS_GOLD_MINSTRET][LKS_XLEN-1:0]
  };
  wire [PEND_W:0] ckpt_step_held = {1'b0, ckpt_pend};
  wire [PEND_W:0] ckpt_step_more = {1'b0, ckpt_pend} + 1'b1;
  wire [2*LKS_XLEN-1:0] ckpt_sum_held = ckpt_count_raw
      + {{(2 * LKS_XLEN - PEND_W - 1) {1'b0}}, ckpt_step_held};
  wire [2*LKS_XLEN-1:0] ckpt_sum_more = ckpt_count_raw
      + {{(2 * LKS_XLEN - PEND_W - 1) {1'b0}}, ckpt_step_more};

  // held-back increments saturate, which only a second upset can reach
  wire [PEND_W-1:0] ckpt_pend_next = !ckpt_count_bad ? {PEND_W{1'b0}}
      : !ckpt_count ? ckpt_pend
      : ckpt_step_more[PEND_W] ? {PEND_W{1'b1}} : ckpt_step_more[PEND_W-1:0];

  // The checkers compare the copies themselves, so the disagreement flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  rgv_lks_tmr #(
      .W(PEND_W)
  ) u_pend (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(ckpt_pend_next),
      .q_o(ckpt_pend),
      .differ_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The encoded sums are kept whole, since synthesis would otherwise fold the
  // late count back into the carry chain of one shared adder.
  (* keep = "true" *)wire [LKS_WORD_W-1:0] ckpt_lo_held_word;
  (* keep = "true" *)wire [LKS_WORD_W-1:0] ckpt_hi_held_word;
  (* keep = "true" *)wire [LKS_WORD_W-1:0] ckpt_lo_more_word;
  (* keep = "true" *)wire [LKS_WORD_W-1:0] ckpt_hi_more_word;

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_lo_held (
      .data_i(ckpt_sum_held[LKS_XLEN-1:0]),
      .word_o(ckpt_lo_held_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_hi_held (
      .data_i(ckpt_sum_held[2*LKS_XLEN-1:LKS_XLEN]),
      .word_o(ckpt_hi_held_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_lo_more (
      .data_i(ckpt_sum_more[LKS_XLEN-1:0]),
      .word_o(ckpt_lo_more_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_hi_more (
      .data_i(ckpt_sum_more[2*LKS_XLEN-1:LKS_XLEN]),
      .word_o(ckpt_hi_more_word)
  );

  wire [LKS_WORD_W-1:0] ckpt_lo_fixed_word;
  wire [LKS_WORD_W-1:0] ckpt_hi_fixed_word;

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_lo_fixed (
      .data_i(ckpt_lo_fixed),
      .word_o(ckpt_lo_fixed_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_hi_fixed (
      .data_i(ckpt_hi_fixed),
      .word_o(ckpt_hi_fixed_word)
  );

  // A CSR write of either half stores the written word as it came from the compare.
  wire [LKS_WORD_W-1:0] ckpt_lo_word = ckpt_set_lo ? rt_csr_word_i
      : ckpt_count_bad ? ckpt_lo_fixed_word : ckpt_count ? ckpt_lo_more_word : ckpt_lo_held_word;
  wire [LKS_WORD_W-1:0] ckpt_hi_word = ckpt_set_hi ? rt_csr_word_i
      : ckpt_count_bad ? ckpt_hi_fixed_word : ckpt_count ? ckpt_hi_more_word : ckpt_hi_held_word;

  // SCRUB
  // One word is read every cycle and its correction is written back in the next
  // cycle. A word that an event writes in either cycle keeps the event's value.
  wire [LKS_GOLD_WORDS-1:0] ckpt_event_we;
  wire [LKS_GOLD_WORDS-1:0] ckpt_scrub_we;
  reg [LKS_GOLD_IDX_W-1:0] ckpt_scrub_ptr_q;
  reg [LKS_GOLD_IDX_W-1:0] ckpt_scrub_idx_q;
  reg [LKS_WORD_W-1:0] ckpt_scrub_word_q;
  reg ckpt_scrub_valid_q;
  reg ckpt_scrub_stale_q;
  wire [SLOTS-1:0] ckpt_event_slot = {{(SLOTS - LKS_GOLD_WORDS) {1'b0}}, ckpt_event_we};
  wire ckpt_scrub_stale_d = ckpt_event_slot[ckpt_scrub_ptr_q];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_scrub_ptr_q   <= {LKS_GOLD_IDX_W{1'b0}};
      ckpt_scrub_idx_q   <= {LKS_GOLD_IDX_W{1'b0}};
      ckpt_scrub_word_q  <= {LKS_WORD_W{1'b0}};
      ckpt_scrub_valid_q <= 1'b0;
      ckpt_scrub_stale_q <= 1'b0;
    end else begin
      ckpt_scrub_valid_q <= 1'b1;
      ckpt_scrub_stale_q <= ckpt_scrub_stale_d;
      ckpt_scrub_idx_q <= ckpt_scrub_ptr_q;
      ckpt_scrub_word_q <= word[ckpt_scrub_ptr_q];
      ckpt_scrub_ptr_q <= (ckpt_scrub_ptr_q >= LAST_WORD) ? {LKS_GOLD_IDX_W{1'b0}}
          : ckpt_scrub_ptr_q + 1'b1;
    end
  end

  wire [LKS_XLEN-1:0] ckpt_scrub_fixed;
  wire ckpt_scrub_single;
  wire ckpt_scrub_double;
  wire [LKS_WORD_W-1:0] ckpt_scrub_word;

  rgv_lks_secded_dec #(
      .DATA_W(LKS_XLEN)
  ) u_dec_scrub (
      .word_i  (ckpt_scrub_word_q),
      .data_o  (ckpt_scrub_fixed),
      .single_o(ckpt_scrub_single),
      .double_o(ckpt_scrub_double)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_enc_scrub (
      .data_i(ckpt_scrub_fixed),
      .word_o(ckpt_scrub_word)
  );

  wire ckpt_scrub_live = ckpt_scrub_valid_q && !ckpt_scrub_stale_q
      && !ckpt_event_slot[ckpt_scrub_idx_q];
  wire ckpt_scrub_fix = ckpt_scrub_live && ckpt_scrub_single;

  // WORDS

  genvar index;
  generate
    for (index = 0; index < LKS_GOLD_WORDS; index = index + 1) begin : g_word
      localparam [LKS_WORD_W-1:0] RESET = (index == LKS_GOLD_MSTATUS) ?
          MSTATUS_RESET_WORD : {LKS_WORD_W{1'b0}};
      reg  [LKS_WORD_W-1:0] word_q;
      wire [LKS_WORD_W-1:0] word_d;

      if (index < LKS_GOLD_GPRS) begin : g_gpr
        localparam [LKS_REG_IDX_W-1:0] GPR = index + 1;
        assign ckpt_event_we[index] = ckpt_rd_write && rt_rd_idx_i == GPR;
        assign word_d = rt_rd_word_i;
      end else if (index == LKS_GOLD_MEPC) begin : g_mepc
        assign ckpt_event_we[index] = ckpt_trap_write
            || (ckpt_csr_write && rt_csr_addr_i == LKS_CSR_MEPC);
        assign word_d = rt_trap_i ? rt_pc_word_i : rt_csr_word_i;
      end else if (index == LKS_GOLD_MCAUSE) begin : g_mcause
        assign ckpt_event_we[index] = ckpt_trap_write
            || (ckpt_csr_write && rt_csr_addr_i == LKS_CSR_MCAUSE);
        assign word_d = rt_trap_i ? rt_cause_word_i : rt_csr_word_i;
      end else if (index == LKS_GOLD_MTVAL) begin : g_mtval
        assign ckpt_event_we[index] = ckpt_trap_write
            || (ckpt_csr_write && rt_csr_addr_i == LKS_CSR_MTVAL);
        assign word_d = rt_trap_i ? rt_tval_word_i : rt_csr_word_i;
      end else if (index == LKS_GOLD_MINSTRET) begin : g_minstret
        assign ckpt_event_we[index] = ckpt_count_write;
        assign word_d = ckpt_lo_word;
      end else if (index == LKS_GOLD_MINSTRETH) begin : g_minstreth
        assign ckpt_event_we[index] = ckpt_count_write;
        assign word_d = ckpt_hi_word;
      end else if (index == LKS_GOLD_NPC) begin : g_npc
        assign ckpt_event_we[index] = ckpt_write || boot_i;
        assign word_d = boot_i ? ckpt_boot_word : rt_npc_word_i;
      end else begin : g_csr
        localparam [LKS_CSR_ADDR_W-1:0] CSR = csr_of_word(index);
        assign ckpt_event_we[index] = ckpt_csr_write && rt_csr_addr_i == CSR;
        assign word_d = rt_csr_word_i;
      end

      assign ckpt_scrub_we[index] = ckpt_scrub_fix && ckpt_scrub_idx_q == index
          && !ckpt_event_we[index];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          word_q <= RESET;
        end else if (ckpt_event_we[index]) begin
          word_q <= word_d;
        end else if (ckpt_scrub_we[index]) begin
          word_q <= ckpt_scrub_word;
        end
      end

      assign word[index] = word_q;
    end
  endgenerate

  // RESTORE READ
  // The raw word is registered and decoded on the way out, so an upset of the
  // read register is corrected like one of the word.
  reg [LKS_WORD_W-1:0] ckpt_rd_word_q;
  reg ckpt_rd_valid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_rd_word_q  <= {LKS_WORD_W{1'b0}};
      ckpt_rd_valid_q <= 1'b0;
    end else begin
      ckpt_rd_valid_q <= rd_valid_i;
      if (rd_valid_i) ckpt_rd_word_q <= word[rd_idx_i];
    end
  end

  // Restore reads and the next-pc decoder correct on the way and leave the
  // count of corrected words to the scrub, which finds the same word later.
  // The next-pc word is also read through the restore port before every
  // resume, which reports it if it is uncorrectable.
  wire ckpt_rd_double;

  /* verilator lint_off PINCONNECTEMPTY */
  rgv_lks_secded_dec #(
      .DATA_W(LKS_XLEN)
  ) u_dec_rd (
      .word_i  (ckpt_rd_word_q),
      .data_o  (rd_data_o),
      .single_o(),
      .double_o(ckpt_rd_double)
  );

  // GOLDEN NEXT PC
  rgv_lks_secded_dec #(
      .DATA_W(LKS_XLEN)
  ) u_dec_npc (
      .word_i  (word[LKS_GOLD_NPC]),
      .data_o  (npc_o),
      .single_o(),
      .double_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ERRORS
  wire ckpt_count_fixed = ckpt_count_write && (ckpt_lo_single || ckpt_hi_single);

  assign ue_o = (ckpt_scrub_live && ckpt_scrub_double) || (ckpt_rd_valid_q && ckpt_rd_double);
  assign corrected_o = |ckpt_scrub_we || ckpt_count_fixed;

endmodule
