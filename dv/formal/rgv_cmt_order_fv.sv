// Formal harness: the commit unit answers every allocated instruction once, in allocation order.
module rgv_cmt_order_fv (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         alloc_valid_i,
    input logic [  2:0] alloc_tag_i,
    input logic [  2:0] alloc_unit_i,
    input logic         alloc_done_i,
    input logic         alloc_trap_i,
    input logic [  4:0] alloc_cause_i,
    input logic [ 31:0] alloc_data_i,
    input logic [  8:0] alloc_vstart_i,
    input logic [  8:0] alloc_vtype_i,
    input logic [  9:0] alloc_vl_i,
    input logic [  4:0] cpl_valid_i,
    input logic [ 14:0] cpl_rob_i,
    input logic [159:0] cpl_data_i,
    input logic         cpl_trap_i,
    input logic [  4:0] cpl_cause_i,
    input logic [  8:0] cpl_vstart_i,
    input logic [  4:0] sat_valid_i,
    input logic [ 14:0] sat_rob_i,
    input logic         resp_ready_i,
    input logic         err_valid_i,
    input logic [ 31:0] err_tval_i,
    input logic         sb_fault_i,
    input logic         vrf_idle_i,
    input logic [  4:0] stop_valid_i,
    input logic [ 14:0] stop_rob_i,
    input logic [ 44:0] stop_vstart_i,
    input logic [  1:0] wr_valid_i,
    input logic [ 13:0] wr_addr_i,
    input logic [  5:0] wr_rob_i,
    input logic [311:0] wr_old_i,
    input logic         track_i          // follow the instruction allocated in this cycle
);

  localparam int COUNT_W = 5;

  // DESIGN
  logic [2:0] rob_tail;
  logic [2:0] rob_head;
  logic rob_full;
  logic rob_empty;
  logic resp_valid;
  logic [2:0] resp_tag;
  logic resp_trap;
  logic cmt_restore;
  logic flush;
  logic busy;

  /* verilator lint_off PINCONNECTEMPTY */
  rgv_cmt dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_tag_i      (alloc_tag_i),
      .alloc_unit_i     (alloc_unit_i),
      .alloc_done_i     (alloc_done_i),
      .alloc_trap_i     (alloc_trap_i),
      .alloc_cause_i    (alloc_cause_i),
      .alloc_data_i     (alloc_data_i),
      .alloc_vstart_i   (alloc_vstart_i),
      .alloc_vtype_i    (alloc_vtype_i),
      .alloc_vl_i       (alloc_vl_i),
      .rob_tail_o       (rob_tail),
      .rob_head_o       (rob_head),
      .rob_full_o       (rob_full),
      .rob_empty_o      (rob_empty),
      .cpl_valid_i      (cpl_valid_i),
      .cpl_rob_i        (cpl_rob_i),
      .cpl_data_i       (cpl_data_i),
      .cpl_trap_i       (cpl_trap_i),
      .cpl_cause_i      (cpl_cause_i),
      .cpl_vstart_i     (cpl_vstart_i),
      .sat_valid_i      (sat_valid_i),
      .sat_rob_i        (sat_rob_i),
      .resp_valid_o     (resp_valid),
      .resp_ready_i     (resp_ready_i),
      .resp_tag_o       (resp_tag),
      .resp_trap_o      (resp_trap),
      .resp_data_o      (),
      .resp_cause_o     (),
      .resp_vstart_o    (),
      .cmt_valid_o      (),
      .cmt_vxsat_o      (),
      .cmt_trap_o       (),
      .cmt_trap_vstart_o(),
      .cmt_trap_vtype_o (),
      .cmt_trap_vl_o    (),
      .cmt_restore_o    (cmt_restore),
      .cmt_err_o        (),
      .err_valid_i      (err_valid_i),
      .err_tval_i       (err_tval_i),
      .sb_fault_i       (sb_fault_i),
      .vrf_idle_i       (vrf_idle_i),
      .stop_valid_i     (stop_valid_i),
      .stop_rob_i       (stop_rob_i),
      .stop_vstart_i    (stop_vstart_i),
      .trap_hold_o      (),
      .flush_o          (flush),
      .wr_valid_i       (wr_valid_i),
      .wr_addr_i        (wr_addr_i),
      .wr_rob_i         (wr_rob_i),
      .wr_old_i         (wr_old_i),
      .ul_used_o        (),
      .ul_restore_o     (),
      .ul_restore_addr_o(),
      .ul_restore_old_o (),
      .busy_o           (busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  // Dispatch allocates only into a free entry and not while a trap is being
  // taken or the undo log written back.
  logic started_q;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    assume (started_q || !rst_ni);
    if (alloc_valid_i) assume (!rob_full && !cmt_restore);
  end

  // ALLOCATED AND ANSWERED COUNTS
  // The flush that follows a trap decision discards every instruction
  // younger than the trapping one, which is then the oldest.
  wire allocated = alloc_valid_i;
  wire answered = resp_valid && resp_ready_i;

  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] out_count_q;
  logic tracked_q;
  logic [COUNT_W-1:0] tracked_index_q;
  logic [2:0] tracked_tag_q;
  wire [COUNT_W-1:0] pending = in_count_q - out_count_q;
  wire [COUNT_W-1:0] ahead = tracked_index_q - out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_index_q <= '0;
      tracked_tag_q <= '0;
    end else begin
      if (flush) in_count_q <= out_count_q + 1'b1;
      else if (allocated) in_count_q <= in_count_q + 1'b1;
      if (answered) out_count_q <= out_count_q + 1'b1;
      if (allocated && track_i && !tracked_q) begin
        tracked_q <= 1'b1;
        tracked_index_q <= in_count_q;
        tracked_tag_q <= alloc_tag_i;
      end else if (answered && tracked_q && ahead == '0) begin
        tracked_q <= 1'b0;
      end else if (flush && tracked_q && ahead != '0) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // LEMMAS
  // The counts match the ROB pointers, and the tracked instruction's tag sits
  // in its entry, so that the proof closes by induction.
  wire [3:0] occupancy = dut.cmt_tail_q - dut.cmt_head_q;
  wire [2:0] tracked_entry = rob_head + 3'(ahead);

  always_comb begin
    if (rst_ni && started_q) begin
      if (!flush) assert (5'(occupancy) == pending);
      if (flush) assert (occupancy == 4'd1 && pending != '0);
      if (tracked_q) assert (dut.cmt_tag_q[3*tracked_entry+:3] == tracked_tag_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      assert (pending <= 5'd8);
      if (tracked_q) assert (ahead < pending);
      if (!flush) begin
        assert (rob_empty == (pending == '0));
        assert (busy == (pending != '0));
      end
      if (resp_valid) assert (pending != '0);
      if (resp_valid && tracked_q && ahead == '0) assert (resp_tag == tracked_tag_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && started_q) begin
      cover (answered && tracked_q && ahead == '0 && tracked_index_q == 5'd2);
      cover (flush && pending == 5'd3 && tracked_q && ahead == 5'd1);
      cover (answered && resp_trap && pending == 5'd1 && tracked_q && tracked_index_q == 5'd5);
    end
  end

endmodule
