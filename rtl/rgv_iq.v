// Issue queue: handshake and 8-entry queue of predecoded instructions.
`include "rgv_widths.vh"

module rgv_iq (
    input  wire                   clk_i,
    input  wire                   rst_ni,
    // issue port
    input  wire                   issue_valid_i,
    output wire                   issue_ready_o,
    input  wire [`RGV_INSN_W-1:0] issue_insn_i,
    input  wire [  `RGV_XLEN-1:0] issue_rs1_i,
    input  wire [  `RGV_XLEN-1:0] issue_rs2_i,
    input  wire [ `RGV_TAG_W-1:0] issue_tag_i,
    // control
    input  wire                   vrf_clear_busy_i,
    input  wire                   hold_i,
    input  wire                   flush_i,
    input  wire                   ds_free_i,         // the dispatch stage is empty or dispatches
    // instruction entering the dispatch stage
    output wire                   in_valid_o,
    output wire [`RGV_INSN_W-1:0] in_insn_o,
    output wire [  `RGV_XLEN-1:0] in_scalar_o,
    output wire [  `RGV_XLEN-1:0] in_rs2_o,
    output wire [ `RGV_TAG_W-1:0] in_tag_o,
    output wire                   in_illegal_o,
    output wire [`RGV_UNIT_W-1:0] in_unit_o,
    output wire [  `RGV_OP_W-1:0] in_op_o,
    output wire [`RGV_OPND_W-1:0] in_opnd_o,
    output wire                   in_vset_o,
    output wire                   in_csr_o,
    output wire                   in_uses_vs1_o,
    output wire                   in_uses_vs2_o,
    output wire                   in_reads_vd_o,
    output wire                   in_writes_vd_o,
    output wire                   in_wide_d_o,
    output wire                   in_wide_vs2_o,
    output wire                   in_mask_d_o,
    output wire                   in_single_d_o,
    output wire                   in_single_vs1_o,
    output wire                   in_single_vs2_o,
    output wire                   in_red_o,
    output wire                   in_slideup_o,
    output wire                   in_mem_o,
    output wire [ `RGV_MOP_W-1:0] in_mop_o,
    output wire [ `RGV_EEW_W-1:0] in_eew_o,
    output wire                   in_csr_sync_o,
    output wire                   in_csr_write_o,
    output wire                   in_vset_keep_o,
    output wire                   in_vset_max_o,
    output wire                   queue_busy_o
);

  `include "rgv_defines.vh"

  localparam integer ENTRY_W = 32 + 32 + 32 + 3 + 1 + 3 + 6 + 2 + 2 + 13 + 2 + 2 + 4;
  localparam integer PTR_W = 3;
  localparam integer COUNT_W = 4;

  // PREDECODE
  wire iq_illegal;
  wire [2:0] iq_unit;
  wire [5:0] iq_op;
  wire [1:0] iq_opnd;
  wire iq_vset;
  wire iq_csr;
  wire iq_uses_vs1;
  wire iq_uses_vs2;
  wire iq_reads_vd;
  wire iq_writes_vd;
  wire iq_wide_d;
  wire iq_wide_vs2;
  wire iq_mask_d;
  wire iq_single_d;
  wire iq_single_vs1;
  wire iq_single_vs2;
  wire iq_red;
  wire iq_slideup;
  wire iq_mem;
  wire [1:0] iq_mop;
  wire [1:0] iq_eew;
  wire iq_csr_sync;
  wire iq_csr_write;
  wire iq_vset_keep;
  wire iq_vset_max;
  wire [31:0] iq_scalar;
  wire [31:0] iq_rs2;

  rgv_issue_pre u_pre (
      .insn_i(issue_insn_i),
      .rs1_i(issue_rs1_i),
      .rs2_i(issue_rs2_i),
      .illegal_o(iq_illegal),
      .unit_o(iq_unit),
      .op_o(iq_op),
      .opnd_o(iq_opnd),
      .vset_o(iq_vset),
      .csr_o(iq_csr),
      .uses_vs1_o(iq_uses_vs1),
      .uses_vs2_o(iq_uses_vs2),
      .reads_vd_o(iq_reads_vd),
      .writes_vd_o(iq_writes_vd),
      .wide_d_o(iq_wide_d),
      .wide_vs2_o(iq_wide_vs2),
      .mask_d_o(iq_mask_d),
      .single_d_o(iq_single_d),
      .single_vs1_o(iq_single_vs1),
      .single_vs2_o(iq_single_vs2),
      .red_o(iq_red),
      .slideup_o(iq_slideup),
      .mem_o(iq_mem),
      .mop_o(iq_mop),
      .eew_o(iq_eew),
      .csr_sync_o(iq_csr_sync),
      .csr_write_o(iq_csr_write),
      .vset_keep_o(iq_vset_keep),
      .vset_max_o(iq_vset_max),
      .scalar_o(iq_scalar),
      .rs2_o(iq_rs2)
  );

  wire [ENTRY_W-1:0] iq_entry = {
    issue_insn_i,
    iq_scalar,
    iq_rs2,
    issue_tag_i,
    iq_illegal,
    iq_unit,
    iq_op,
    iq_opnd,
    iq_vset,
    iq_csr,
    iq_uses_vs1,
    iq_uses_vs2,
    iq_reads_vd,
    iq_writes_vd,
    iq_wide_d,
    iq_wide_vs2,
    iq_mask_d,
    iq_single_d,
    iq_single_vs1,
    iq_single_vs2,
    iq_red,
    iq_slideup,
    iq_mem,
    iq_mop,
    iq_eew,
    iq_csr_sync,
    iq_csr_write,
    iq_vset_keep,
    iq_vset_max
  };

  // QUEUE
  reg [ENTRY_W-1:0] queue_q[0:RGV_IQ_DEPTH-1];
  reg [PTR_W-1:0] head_q;
  reg [PTR_W-1:0] tail_q;
  reg [COUNT_W-1:0] count_q;
  reg run_q;

  wire queue_empty = (count_q == {COUNT_W{1'b0}});
  wire queue_full = (count_q == RGV_IQ_DEPTH[COUNT_W-1:0]);

  // Ready comes from registered state only. An instruction accepted in a flush
  // cycle is dropped with the rest.
  assign issue_ready_o = run_q && !vrf_clear_busy_i && !queue_full && !hold_i;

  wire accept = issue_valid_i && issue_ready_o && !flush_i;
  wire pop = ds_free_i && !queue_empty && !flush_i;
  wire push = accept && !(ds_free_i && queue_empty);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (flush_i) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= iq_entry;
    end
  end

  // ENTERING INSTRUCTION
  // The queue head goes first. The port feeds the dispatch stage only past an empty queue.
  wire [ENTRY_W-1:0] in_entry = queue_empty ? iq_entry : queue_q[head_q];

  assign {
    in_insn_o,
    in_scalar_o,
    in_rs2_o,
    in_tag_o,
    in_illegal_o,
    in_unit_o,
    in_op_o,
    in_opnd_o,
    in_vset_o,
    in_csr_o,
    in_uses_vs1_o,
    in_uses_vs2_o,
    in_reads_vd_o,
    in_writes_vd_o,
    in_wide_d_o,
    in_wide_vs2_o,
    in_mask_d_o,
    in_single_d_o,
    in_single_vs1_o,
    in_single_vs2_o,
    in_red_o,
    in_slideup_o,
    in_mem_o,
    in_mop_o,
    in_eew_o,
    in_csr_sync_o,
    in_csr_write_o,
    in_vset_keep_o,
    in_vset_max_o
  } = in_entry;

  assign in_valid_o = ds_free_i && !flush_i && (!queue_empty || accept);
  assign queue_busy_o = !queue_empty;

endmodule
