// Formal harness: scoreboard copies upset against a reference scoreboard that sees none.
module rgv_sb_upset_fv #(
    parameter int NREG = 8,
    parameter int EGS = 2,
    parameter bit DOUBLE = 1'b0  // two copies of one register may flip in one cycle
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 ds_valid_i,
    input logic [ NREG*EGS-1:0] ds_inc_i,
    input logic [          1:0] wb_valid_i,
    input logic [         13:0] wb_addr_i,
    input logic [          2:0] upset_i     // copies whose stored value flips at this edge
);

  localparam int ENTRY_W = 2 * EGS + 1;
  localparam int SB_W = NREG * ENTRY_W;
  localparam int NEG = NREG * EGS;
  localparam logic [ENTRY_W-1:0] RESET_ENTRY = '0;

  // DESIGN AND REFERENCE
  logic [2*NEG-1:0] pend;
  logic fault;
  logic [2*NEG-1:0] ref_pend;
  logic ref_fault;

  rgv_sb #(
      .NREG(NREG),
      .EGS (EGS)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .ds_valid_i(ds_valid_i),
      .ds_inc_i  (ds_inc_i),
      .wb_valid_i(wb_valid_i),
      .wb_addr_i (wb_addr_i),
      .pend_o    (pend),
      .fault_o   (fault)
  );

  rgv_sb #(
      .NREG(NREG),
      .EGS (EGS)
  ) reference (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .ds_valid_i(ds_valid_i),
      .ds_inc_i  (ds_inc_i),
      .wb_valid_i(wb_valid_i),
      .wb_addr_i (wb_addr_i),
      .pend_o    (ref_pend),
      .fault_o   (ref_fault)
  );

  // UPSET ENABLES
  // The script makes each copy's stored value free in a cycle whose enable is
  // set, and the assumptions below narrow that value to one flipped bit.
  wire upset_en_0 = upset_i[0];
  wire upset_en_1 = upset_i[1];
  wire upset_en_2 = upset_i[2];

  logic [SB_W-1:0] stored[3];
  logic [SB_W-1:0] next_value[3];
  assign stored[0] = dut.g_copy[0].u_copy.entry_q;
  assign stored[1] = dut.g_copy[1].u_copy.entry_q;
  assign stored[2] = dut.g_copy[2].u_copy.entry_q;
  assign next_value[0] = flush_i ? {NREG{RESET_ENTRY}} : dut.g_copy[0].u_copy.entry_d;
  assign next_value[1] = flush_i ? {NREG{RESET_ENTRY}} : dut.g_copy[1].u_copy.entry_d;
  assign next_value[2] = flush_i ? {NREG{RESET_ENTRY}} : dut.g_copy[2].u_copy.entry_d;

  // HISTORY
  logic started_q;  // one reset cycle has passed
  logic [2:0] upset_q;
  logic [2:0] upset_qq;
  logic [SB_W-1:0] expect_q[3];

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    upset_q <= upset_i;
    upset_qq <= upset_q;
    for (int c = 0; c < 3; c++) expect_q[c] <= next_value[c];
  end

  initial started_q = 1'b0;
  initial upset_q = 3'b000;
  initial upset_qq = 3'b000;

  // FLIPPED BITS
  logic [SB_W-1:0] flipped[3];
  logic [NREG-1:0] flipped_reg[3];

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      flipped[c] = stored[c] ^ expect_q[c];
      for (int r = 0; r < NREG; r++) flipped_reg[c][r] = |flipped[c][r*ENTRY_W+:ENTRY_W];
    end
  end

  wire [NREG-1:0] flipped_regs = flipped_reg[0] | flipped_reg[1] | flipped_reg[2];
  wire two_copies_q = $countones(upset_q) == 2;
  wire two_copies_qq = $countones(upset_qq) == 2;

  // ASSUMPTIONS
  always_comb begin
    assume (started_q || !rst_ni);
    if (!rst_ni) assume (upset_i == 3'b000);
    if (DOUBLE) assume ($countones(upset_i) <= 2);
    else assume ($countones(upset_i) <= 1);
    for (int c = 0; c < 3; c++) begin
      if (started_q && upset_q[c]) assume (flipped[c] != '0 && (flipped[c] & (flipped[c] - 1'b1)) == '0);
    end
    if (started_q && two_copies_q) assume ((flipped_regs & (flipped_regs - 1'b1)) == '0);
  end

  // SINGLE UPSET: OUTVOTED AND REPAIRED
  // A copy that was not upset at the last edge holds what the reference
  // holds, which also makes the proof inductive.
  wire [SB_W-1:0] reference_stored = reference.g_copy[0].u_copy.entry_q;

  always_comb begin
    if (!DOUBLE && rst_ni && started_q) begin
      assert (pend == ref_pend);
      assert (!fault);
      for (int c = 0; c < 3; c++) begin
        if (!upset_q[c]) assert (stored[c] == reference_stored);
      end
      assert (reference.g_copy[1].u_copy.entry_q == reference_stored);
      assert (reference.g_copy[2].u_copy.entry_q == reference_stored);
    end
  end

  // TWO COPIES OF ONE REGISTER: FAULT IN THE CYCLE AFTER THE COPIES HOLD IT
  always_comb begin
    if (DOUBLE && rst_ni && started_q) assert (fault == two_copies_qq);
  end

endmodule
