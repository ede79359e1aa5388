// Formal harness: the issue queue hands on exactly the accepted instructions, in order, across flushes.
module rgv_iq_order_fv (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        issue_valid_i,
    input logic [31:0] issue_insn_i,
    input logic [31:0] issue_rs1_i,
    input logic [31:0] issue_rs2_i,
    input logic [ 2:0] issue_tag_i,
    input logic        vrf_clear_busy_i,
    input logic        hold_i,
    input logic        flush_i,
    input logic        ds_fire_i,
    input logic        track_i           // follow the instruction accepted in this cycle
);

  localparam int COUNT_W = 5;

  // DESIGN
  logic issue_ready;
  logic ds_valid;
  logic iq_busy;
  logic [31:0] ds_insn;
  logic [31:0] ds_scalar;
  logic [31:0] ds_rs2;
  logic [2:0] ds_tag;
  logic [55:0] ds_decode;  // every predecoded field
  logic [55:0] tracked_decode;

  rgv_iq dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid_i),
      .issue_ready_o   (issue_ready),
      .issue_insn_i    (issue_insn_i),
      .issue_rs1_i     (issue_rs1_i),
      .issue_rs2_i     (issue_rs2_i),
      .issue_tag_i     (issue_tag_i),
      .vrf_clear_busy_i(vrf_clear_busy_i),
      .hold_i          (hold_i),
      .flush_i         (flush_i),
      .ds_fire_i       (ds_fire_i),
      .ds_valid_o      (ds_valid),
      .ds_insn_o       (ds_insn),
      .ds_scalar_o     (ds_scalar),
      .ds_rs2_o        (ds_rs2),
      .ds_tag_o        (ds_tag),
      .ds_illegal_o    (ds_decode[0]),
      .ds_unit_o       (ds_decode[3:1]),
      .ds_op_o         (ds_decode[9:4]),
      .ds_opnd_o       (ds_decode[11:10]),
      .ds_vset_o       (ds_decode[12]),
      .ds_csr_o        (ds_decode[13]),
      .ds_uses_vs1_o   (ds_decode[14]),
      .ds_uses_vs2_o   (ds_decode[15]),
      .ds_reads_vd_o   (ds_decode[16]),
      .ds_writes_vd_o  (ds_decode[17]),
      .ds_wide_d_o     (ds_decode[18]),
      .ds_wide_vs2_o   (ds_decode[19]),
      .ds_mask_d_o     (ds_decode[20]),
      .ds_single_d_o   (ds_decode[21]),
      .ds_single_vs1_o (ds_decode[22]),
      .ds_single_vs2_o (ds_decode[23]),
      .ds_red_o        (ds_decode[24]),
      .ds_slideup_o    (ds_decode[25]),
      .ds_mem_o        (ds_decode[26]),
      .ds_mop_o        (ds_decode[28:27]),
      .ds_eew_o        (ds_decode[30:29]),
      .ds_csr_sync_o   (ds_decode[31]),
      .ds_csr_write_o  (ds_decode[32]),
      .ds_vset_keep_o  (ds_decode[33]),
      .ds_vset_max_o   (ds_decode[34]),
      .iq_busy_o       (iq_busy)
  );

  assign ds_decode[55:35] = '0;
  assign tracked_decode[55:35] = '0;

  // TRACKED INSTRUCTION
  // Its predecode is recomputed from what was accepted, so every field that
  // leaves the dispatch end is compared.
  logic tracked_q;
  logic [COUNT_W-1:0] tracked_index_q;
  logic [31:0] tracked_insn_q;
  logic [31:0] tracked_rs1_q;
  logic [31:0] tracked_rs2_q;
  logic [2:0] tracked_tag_q;
  logic [31:0] tracked_scalar;
  logic [31:0] tracked_rs2_pre;

  rgv_issue_pre tracked_pre (
      .insn_i      (tracked_insn_q),
      .rs1_i       (tracked_rs1_q),
      .rs2_i       (tracked_rs2_q),
      .illegal_o   (tracked_decode[0]),
      .unit_o      (tracked_decode[3:1]),
      .op_o        (tracked_decode[9:4]),
      .opnd_o      (tracked_decode[11:10]),
      .vset_o      (tracked_decode[12]),
      .csr_o       (tracked_decode[13]),
      .uses_vs1_o  (tracked_decode[14]),
      .uses_vs2_o  (tracked_decode[15]),
      .reads_vd_o  (tracked_decode[16]),
      .writes_vd_o (tracked_decode[17]),
      .wide_d_o    (tracked_decode[18]),
      .wide_vs2_o  (tracked_decode[19]),
      .mask_d_o    (tracked_decode[20]),
      .single_d_o  (tracked_decode[21]),
      .single_vs1_o(tracked_decode[22]),
      .single_vs2_o(tracked_decode[23]),
      .red_o       (tracked_decode[24]),
      .slideup_o   (tracked_decode[25]),
      .mem_o       (tracked_decode[26]),
      .mop_o       (tracked_decode[28:27]),
      .eew_o       (tracked_decode[30:29]),
      .csr_sync_o  (tracked_decode[31]),
      .csr_write_o (tracked_decode[32]),
      .vset_keep_o (tracked_decode[33]),
      .vset_max_o  (tracked_decode[34]),
      .scalar_o    (tracked_scalar),
      .rs2_o       (tracked_rs2_pre)
  );

  // ACCEPTED AND DISPATCHED COUNTS
  // An instruction taken in a flush cycle is discarded with the rest.
  wire accepted = issue_valid_i && issue_ready && !flush_i;
  wire leaving = ds_valid && ds_fire_i && !flush_i;

  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] out_count_q;
  wire [COUNT_W-1:0] pending = in_count_q - out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_index_q <= '0;
    end else if (flush_i) begin
      in_count_q <= '0;
      out_count_q <= '0;
      tracked_q <= 1'b0;
    end else begin
      if (accepted) in_count_q <= in_count_q + 1'b1;
      if (leaving) out_count_q <= out_count_q + 1'b1;
      if (accepted && track_i && !tracked_q) begin
        tracked_q <= 1'b1;
        tracked_index_q <= in_count_q;
      end else if (leaving && tracked_q && out_count_q == tracked_index_q) begin
        tracked_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accepted && track_i && !tracked_q) begin
      tracked_insn_q <= issue_insn_i;
      tracked_rs1_q <= issue_rs1_i;
      tracked_rs2_q <= issue_rs2_i;
      tracked_tag_q <= issue_tag_i;
    end
  end

  // ENVIRONMENT
  logic started_q;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    assume (started_q || !rst_ni);
    if (ds_fire_i) assume (ds_valid);
  end

  // QUEUE POSITION OF THE TRACKED INSTRUCTION
  // These lemmas tie the counts to the queue state so that the proof closes
  // by induction.
  wire [COUNT_W-1:0] ahead = tracked_index_q - out_count_q;
  wire [2:0] slot = dut.head_q + 3'(ahead - 1'b1);
  wire [170:0] tracked_entry = {
    tracked_insn_q,
    tracked_scalar,
    tracked_rs2_pre,
    tracked_tag_q,
    tracked_decode[0],
    tracked_decode[3:1],
    tracked_decode[9:4],
    tracked_decode[11:10],
    tracked_decode[12],
    tracked_decode[13],
    tracked_decode[14],
    tracked_decode[15],
    tracked_decode[16],
    tracked_decode[17],
    tracked_decode[18],
    tracked_decode[19],
    tracked_decode[20],
    tracked_decode[21],
    tracked_decode[22],
    tracked_decode[23],
    tracked_decode[24],
    tracked_decode[25],
    tracked_decode[26],
    tracked_decode[28:27],
    tracked_decode[30:29],
    tracked_decode[31],
    tracked_decode[32],
    tracked_decode[33],
    tracked_decode[34]
  };

  always_comb begin
    if (rst_ni && started_q) begin
      assert (5'(dut.count_q) + 5'(dut.ds_valid_q) == pending);
      assert (dut.tail_q == dut.head_q + 3'(dut.count_q));
      if (tracked_q && ahead == '0) assert (dut.ds_entry_q == tracked_entry);
      if (tracked_q && ahead != '0) assert (dut.queue_q[slot] == tracked_entry);
    end
  end

  // PROPERTIES
  wire tracked_at_head = tracked_q && out_count_q == tracked_index_q;

  always_comb begin
    if (rst_ni && started_q) begin
      assert (pending <= 5'd9);
      assert (ds_valid == (pending != '0));
      assert (iq_busy == (pending != '0));
      if (tracked_q) assert (pending > tracked_index_q - out_count_q);
      if (ds_valid && tracked_at_head) begin
        assert (ds_insn == tracked_insn_q);
        assert (ds_tag == tracked_tag_q);
        assert (ds_scalar == tracked_scalar);
        assert (ds_rs2 == tracked_rs2_pre);
        assert (ds_decode == tracked_decode);
      end
    end
  end

endmodule
