// Formal harness: what enters the dispatch stage is exactly what the issue queue accepted, in order, across flushes.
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
    input logic        ds_free_i,
    input logic        track_i           // follow the instruction accepted in this cycle
);

  localparam int COUNT_W = 5;
  localparam int DECODE_W = 35;  // every predecoded field
  localparam int ENTRY_W = 32 + 32 + 32 + 3 + DECODE_W;

  // DESIGN
  logic issue_ready;
  logic in_valid;
  logic queue_busy;
  logic [31:0] in_insn;
  logic [31:0] in_scalar;
  logic [31:0] in_rs2;
  logic [2:0] in_tag;
  logic [DECODE_W-1:0] in_decode;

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
      .ds_free_i       (ds_free_i),
      .in_valid_o      (in_valid),
      .in_insn_o       (in_insn),
      .in_scalar_o     (in_scalar),
      .in_rs2_o        (in_rs2),
      .in_tag_o        (in_tag),
      .in_illegal_o    (in_decode[0]),
      .in_unit_o       (in_decode[3:1]),
      .in_op_o         (in_decode[9:4]),
      .in_opnd_o       (in_decode[11:10]),
      .in_vset_o       (in_decode[12]),
      .in_csr_o        (in_decode[13]),
      .in_uses_vs1_o   (in_decode[14]),
      .in_uses_vs2_o   (in_decode[15]),
      .in_reads_vd_o   (in_decode[16]),
      .in_writes_vd_o  (in_decode[17]),
      .in_wide_d_o     (in_decode[18]),
      .in_wide_vs2_o   (in_decode[19]),
      .in_mask_d_o     (in_decode[20]),
      .in_single_d_o   (in_decode[21]),
      .in_single_vs1_o (in_decode[22]),
      .in_single_vs2_o (in_decode[23]),
      .in_red_o        (in_decode[24]),
      .in_slideup_o    (in_decode[25]),
      .in_mem_o        (in_decode[26]),
      .in_mop_o        (in_decode[28:27]),
      .in_eew_o        (in_decode[30:29]),
      .in_csr_sync_o   (in_decode[31]),
      .in_csr_write_o  (in_decode[32]),
      .in_vset_keep_o  (in_decode[33]),
      .in_vset_max_o   (in_decode[34]),
      .queue_busy_o    (queue_busy)
  );

  // REFERENCE PREDECODE
  // Each expected instruction is predecoded here from what was accepted, so
  // every field that enters the dispatch stage is compared.
  logic tracked_q;
  logic [COUNT_W-1:0] tracked_index_q;
  logic [31:0] tracked_insn_q;
  logic [31:0] tracked_rs1_q;
  logic [31:0] tracked_rs2_q;
  logic [2:0] tracked_tag_q;
  logic [DECODE_W-1:0] tracked_decode;
  logic [31:0] tracked_scalar;
  logic [31:0] tracked_rs2_pre;
  logic [DECODE_W-1:0] port_decode;
  logic [31:0] port_scalar;
  logic [31:0] port_rs2_pre;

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

  rgv_issue_pre port_pre (
      .insn_i      (issue_insn_i),
      .rs1_i       (issue_rs1_i),
      .rs2_i       (issue_rs2_i),
      .illegal_o   (port_decode[0]),
      .unit_o      (port_decode[3:1]),
      .op_o        (port_decode[9:4]),
      .opnd_o      (port_decode[11:10]),
      .vset_o      (port_decode[12]),
      .csr_o       (port_decode[13]),
      .uses_vs1_o  (port_decode[14]),
      .uses_vs2_o  (port_decode[15]),
      .reads_vd_o  (port_decode[16]),
      .writes_vd_o (port_decode[17]),
      .wide_d_o    (port_decode[18]),
      .wide_vs2_o  (port_decode[19]),
      .mask_d_o    (port_decode[20]),
      .single_d_o  (port_decode[21]),
      .single_vs1_o(port_decode[22]),
      .single_vs2_o(port_decode[23]),
      .red_o       (port_decode[24]),
      .slideup_o   (port_decode[25]),
      .mem_o       (port_decode[26]),
      .mop_o       (port_decode[28:27]),
      .eew_o       (port_decode[30:29]),
      .csr_sync_o  (port_decode[31]),
      .csr_write_o (port_decode[32]),
      .vset_keep_o (port_decode[33]),
      .vset_max_o  (port_decode[34]),
      .scalar_o    (port_scalar),
      .rs2_o       (port_rs2_pre)
  );

  // ACCEPTED AND ENTERED COUNTS
  // An instruction taken in a flush cycle is discarded with the rest. One
  // that finds the queue empty and the dispatch stage free enters at once and
  // is judged against the port.
  wire accepted = issue_valid_i && issue_ready && !flush_i;

  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] out_count_q;
  wire [COUNT_W-1:0] pending = in_count_q - out_count_q;
  wire bypass = in_valid && pending == '0;
  wire tracked_at_head = tracked_q && out_count_q == tracked_index_q;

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
      if (in_valid) out_count_q <= out_count_q + 1'b1;
      if (accepted && !bypass && track_i && !tracked_q) begin
        tracked_q <= 1'b1;
        tracked_index_q <= in_count_q;
      end else if (in_valid && tracked_at_head) begin
        tracked_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accepted && !bypass && track_i && !tracked_q) begin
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
  end

  // QUEUE POSITION OF THE TRACKED INSTRUCTION
  // These lemmas tie the counts to the queue state so that the proof closes
  // by induction.
  wire [COUNT_W-1:0] ahead = tracked_index_q - out_count_q;
  wire [2:0] slot = dut.head_q + 3'(ahead);
  wire [ENTRY_W-1:0] tracked_entry = {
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
      assert (5'(dut.count_q) == pending);
      assert (dut.tail_q == dut.head_q + 3'(dut.count_q));
      if (tracked_q) assert (dut.queue_q[slot] == tracked_entry);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      assert (pending <= 5'd8);
      assert (queue_busy == (pending != '0));
      if (tracked_q) assert (pending > ahead);

      // nothing enters that was not accepted, and nothing is held back from a free stage
      if (in_valid) assert (ds_free_i && !flush_i && (pending != '0 || accepted));
      if (ds_free_i && !flush_i && (pending != '0 || accepted)) assert (in_valid);

      // the oldest pending instruction enters, or the accepted one past an empty queue
      if (in_valid && tracked_at_head) begin
        assert (in_insn == tracked_insn_q);
        assert (in_tag == tracked_tag_q);
        assert (in_scalar == tracked_scalar);
        assert (in_rs2 == tracked_rs2_pre);
        assert (in_decode == tracked_decode);
      end
      if (bypass) begin
        assert (accepted);
        assert (in_insn == issue_insn_i);
        assert (in_tag == issue_tag_i);
        assert (in_scalar == port_scalar);
        assert (in_rs2 == port_rs2_pre);
        assert (in_decode == port_decode);
      end
    end
  end

endmodule
