// Block-level invariants, kept from dispatch, write reports, completion and responses.
/* verilator lint_off SYNCASYNCNET */
module rgv_top_chk (
    input logic clk_i,
    input logic rst_ni,

    // issue and response ports
    input logic        issue_valid_i,
    input logic        issue_ready_o,
    input logic [31:0] issue_insn_i,
    input logic [31:0] issue_rs1_i,
    input logic [31:0] issue_rs2_i,
    input logic [ 2:0] issue_tag_i,
    input logic        resp_valid_o,
    input logic        resp_ready_i,
    input logic        resp_trap_o,
    input logic [ 4:0] resp_cause_o,
    input logic [ 8:0] resp_vstart_o,

    // dispatch bus and ROB allocation
    input logic [4:0] ds_valid,
    input logic [5:0] ds_op,
    input logic [4:0] ds_vd,
    input logic [31:0] ds_scalar,
    input logic [1:0] ds_sew,
    input logic [9:0] ds_vl,
    input logic [8:0] ds_vstart,
    input logic [2:0] ds_rob,
    input logic [1:0] ds_mop,
    input logic [1:0] ds_eew,
    input logic       alloc_valid,
    input logic [2:0] rob_tail,

    // micro-op grants
    input logic [ 4:0] gr_gnt,
    input logic [14:0] gr_rd_en,
    input logic [104:0] gr_rd_addr,
    input logic [14:0] gr_rob,

    // write reports, completion and traps
    input logic [ 1:0] wp_valid,
    input logic [13:0] wp_addr,
    input logic [ 5:0] wp_rob,
    input logic [ 4:0] rp_wbkill,
    input logic [ 4:0] cpl_valid,
    input logic [14:0] cpl_rob,
    input logic        flush,
    input logic        cmt_restore,
    input logic        vrf_clear_busy,

    // undo-log write-back
    input logic [ 1:0] ul_restore,
    input logic [13:0] ul_restore_addr,
    input logic [14:0] rd_early
);

  `include "rgv_defines.vh"

  import rgv_chk_pkg::dest_kind_e;
  import rgv_chk_pkg::DEST_NONE;
  import rgv_chk_pkg::DEST_BODY;
  import rgv_chk_pkg::DEST_ELEM0;
  import rgv_chk_pkg::dest_kind;
  import rgv_chk_pkg::dest_width;
  import rgv_chk_pkg::first_element;
  import rgv_chk_pkg::written_egs;

  localparam int NU = RGV_NUNIT;
  localparam int NRD = RGV_NRD;
  localparam int NWR = RGV_NWR;
  localparam int NEG = RGV_NEG;
  localparam int EGA_W = RGV_EGA_W;
  localparam int ROB_W = RGV_ROB_W;
  localparam int ROB_DEPTH = RGV_ROB_DEPTH;
  localparam int RAW_EG_W = RGV_RAW_EG_W;
  localparam int ORDER_DEPTH = 16;  // allocated entries awaiting their response

  // A deposit into two scoreboard copies, or a generation-table field raised
  // to 3, can let a read or write through before its cause 25 trap. The
  // testbench sets this flag in the cycle of such a deposit, and the trap
  // clears it.
  bit sb_double_upset;

  int unsigned cycle;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ISSUE HANDSHAKE
  a_issue_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !issue_ready_o)
  else $error("issue_ready_o high in reset");

  // the scalar core's side: an offered instruction stays until it is taken,
  // except that it may be withdrawn once a trap response has been offered
  logic trap_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trap_seen_q <= 1'b0;
    else if (resp_valid_o && resp_trap_o) trap_seen_q <= 1'b1;
    else if (issue_valid_i && issue_ready_o) trap_seen_q <= 1'b0;
  end

  a_issue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && !issue_ready_o && !trap_seen_q
      && !(resp_valid_o && resp_trap_o) |=> issue_valid_i
      && $stable({issue_insn_i, issue_rs1_i, issue_rs2_i, issue_tag_i}))
  else $error("instruction withdrawn or changed before it was accepted");

  a_issue_ready_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vrf_clear_busy |-> !issue_ready_o)
  else $error("issue_ready_o high during the register-file clear");

  // PER-INSTRUCTION RECORD
  // Indexed by ROB entry, filled at dispatch and kept until the response is
  // offered. It is built from unit-boundary nets only: the dispatch bus, the
  // ROB allocation, grants, the write-port reports (wp_*, rp_wbkill),
  // completions, flush, cmt_restore and the ports. No scoreboard state, ready
  // bit, guard vote or unit counter is read.
  logic                vector_q     [ROB_DEPTH];  // dispatched to a unit
  logic                in_flight_q  [ROB_DEPTH];  // dispatched, not completed or flushed
  logic                completed_q  [ROB_DEPTH];
  int unsigned         age_q        [ROB_DEPTH];  // dispatch order
  int                  unit_q       [ROB_DEPTH];
  logic [         5:0] op_q         [ROB_DEPTH];
  dest_kind_e          kind_q       [ROB_DEPTH];
  int                  base_q       [ROB_DEPTH];
  int                  width_q      [ROB_DEPTH];
  int                  first_q      [ROB_DEPTH];  // first element written
  int                  vl_q         [ROB_DEPTH];
  logic [     NEG-1:0] expected_q   [ROB_DEPTH];
  logic [     NEG-1:0] written_q    [ROB_DEPTH];
  logic [RAW_EG_W-1:0] before_q     [ROB_DEPTH]    [NEG];  // EG as it was before this writer
  int unsigned         dispatches_q;
  logic [   ROB_W-1:0] unit_rob_q   [       NU];
  logic [   ROB_W-1:0] unit_prev_q  [       NU];  // the instruction the unit took before

  // REGISTER-FILE CONTENTS
  // Read through the test-access names, to see what the undo log left behind.
  logic [RAW_EG_W-1:0] vrf_raw      [      NEG];
  for (genvar address = 0; address < NEG; address++) begin : g_eg
    for (genvar lane = 0; lane < RGV_LANES; lane++) begin : g_lane
      assign vrf_raw[address][lane*RGV_WORD_W+:RGV_WORD_W] =
          u_vrf.g_lane[lane].u_lane.g_word[address].word_q;
    end
  end

  // WRITE REPORTS
  // A write that the register file suppressed for an uncorrectable old word
  // is reported with rp_wbkill of its unit and leaves the EG unchanged.
  logic [NWR-1:0] write_counts;
  logic           write_error;
  string          write_error_text;

  always_comb begin
    write_counts = '0;
    write_error = 1'b0;
    write_error_text = "";
    for (int port = 0; port < NWR; port++) begin
      automatic int rob = int'(wp_rob[port*ROB_W+:ROB_W]);
      automatic int eg = int'(wp_addr[port*EGA_W+:EGA_W]);
      if (wp_valid[port]) begin
        if (!vector_q[rob] || !in_flight_q[rob]) begin
          write_error = 1'b1;
          write_error_text = $sformatf("port %0d writes EG %0d for ROB %0d, not in flight",
                                       port, eg, rob);
        end else if (!rp_wbkill[unit_q[rob]]) begin
          write_counts[port] = 1'b1;
          if (!expected_q[rob][eg]) begin
            write_error = 1'b1;
            write_error_text = $sformatf(
                "port %0d writes EG %0d for ROB %0d, outside its body EGs (first element %0d vl %0d)",
                port, eg, rob, first_q[rob], vl_q[rob]);
          end else if (written_q[rob][eg]) begin
            write_error = 1'b1;
            write_error_text = $sformatf("port %0d writes EG %0d a second time for ROB %0d",
                                         port, eg, rob);
          end
        end
      end
    end
    if (wp_valid == {NWR{1'b1}} && wp_addr[0+:EGA_W] == wp_addr[EGA_W+:EGA_W]) begin
      write_error = 1'b1;
      write_error_text = $sformatf("both ports write EG %0d in one cycle", wp_addr[0+:EGA_W]);
    end
  end

  // RESPONSE ORDER
  // Responses come in allocation order, so the entry of each new response is
  // the oldest allocated one. Entries behind a trap were flushed.
  logic [ROB_W-1:0] order_rob_q[ORDER_DEPTH];
  int unsigned      order_head_q;
  int unsigned      order_count_q;
  logic             offered_q;
  logic             new_offer;
  logic [ROB_W-1:0] offer_rob;
  logic             offer_empty;

  assign new_offer   = resp_valid_o && !offered_q;
  assign offer_empty = order_count_q == 0;
  assign offer_rob   = order_rob_q[order_head_q%ORDER_DEPTH];

  // EXACTLY ONCE AT COMMIT
  // A committed instruction has written every EG of its body exactly once. A
  // trapped one has written exactly the EGs of its elements below the trap's
  // vstart.
  logic [NEG-1:0] commit_expected;
  logic           commit_error;
  string          commit_error_text;

  always_comb begin
    commit_expected = '0;
    commit_error = 1'b0;
    commit_error_text = "";
    if (new_offer && !offer_empty && vector_q[offer_rob]) begin
      if (resp_trap_o) begin
        commit_expected = written_egs(kind_q[offer_rob], base_q[offer_rob], width_q[offer_rob],
                                      first_q[offer_rob],
                                      (int'(resp_vstart_o) < vl_q[offer_rob]) ?
                                          int'(resp_vstart_o) : vl_q[offer_rob]);
      end else begin
        commit_expected = expected_q[offer_rob];
        if (!completed_q[offer_rob]) begin
          commit_error = 1'b1;
          commit_error_text = $sformatf("ROB %0d answered before its unit completed it", offer_rob);
        end
      end
      for (int eg = NEG - 1; eg >= 0; eg--) begin
        if (written_q[offer_rob][eg] != commit_expected[eg]) begin
          commit_error = 1'b1;
          commit_error_text = $sformatf(
              "ROB %0d (unit %0d op %0d) %s with EG %0d %s (first element %0d vl %0d%s)", offer_rob,
              unit_q[offer_rob], op_q[offer_rob],
              resp_trap_o ? "trapped" : "committed", eg,
              written_q[offer_rob][eg] ? "written, which it must not write" : "never written",
              first_q[offer_rob], vl_q[offer_rob],
              resp_trap_o ? $sformatf(" trap vstart %0d", resp_vstart_o) : "");
        end
      end
    end
  end

  // TESTBENCH DEPOSITS
  // The testbench keeps the XOR of every change it has deposited into the
  // register-file words and writes it into tb_flips after each deposit, at a
  // falling edge. Its change since the last rising edge gives the deposits of
  // this cycle. A deposited bit stays live until a counted instruction write
  // or an undo-log write-back rewrites its EG at the end of a cycle. Scrub
  // writes are not seen here. They need not be, because every EG that the
  // restore check judges has been rewritten by its flushed writer since.
  /* verilator lint_off UNDRIVEN */
  bit   [NEG*RAW_EG_W-1:0] tb_flips;  // written by the testbench only
  /* verilator lint_on UNDRIVEN */
  bit   [NEG*RAW_EG_W-1:0] tb_flips_q;
  logic [    RAW_EG_W-1:0] flips_now[NEG];
  logic [    RAW_EG_W-1:0] live_q   [NEG];  // deposited bits not rewritten since
  logic [         NEG-1:0] rewritten;

  always_ff @(posedge clk_i) tb_flips_q <= tb_flips;

  always_comb begin
    for (int eg = 0; eg < NEG; eg++) begin
      flips_now[eg] = tb_flips[eg*RAW_EG_W+:RAW_EG_W] ^ tb_flips_q[eg*RAW_EG_W+:RAW_EG_W];
    end
    rewritten = '0;
    for (int port = 0; port < NWR; port++) begin
      if (write_counts[port]) rewritten[wp_addr[port*EGA_W+:EGA_W]] = 1'b1;
      if (ul_restore[port]) rewritten[ul_restore_addr[port*EGA_W+:EGA_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int eg = 0; eg < NEG; eg++) live_q[eg] <= '0;
    end else begin
      for (int eg = 0; eg < NEG; eg++) begin
        live_q[eg] <= rewritten[eg] ? '0 : live_q[eg] ^ flips_now[eg];
      end
    end
  end

  // UNDO-LOG RESTORE
  // After a trap every EG that a flushed instruction wrote holds again the
  // raw words that the oldest such write overwrote. The write port read them
  // a cycle before its write, so a deposit made in the write cycle itself is
  // not in the log and is taken off the recorded image. A bit deposited
  // before that read comes back with the restore. The only difference
  // allowed is a bit deposited after the last write-back of its EG.
  logic                restore_wait_q;
  logic [     NEG-1:0] restore_due_q;
  logic [RAW_EG_W-1:0] restore_image_q[NEG];
  logic                restore_error;
  string               restore_error_text;

  always_comb begin
    restore_error = 1'b0;
    restore_error_text = "";
    if (restore_wait_q && issue_ready_o && !cmt_restore) begin
      for (int eg = 0; eg < NEG; eg++) begin
        if (restore_due_q[eg]) begin
          for (int lane = 0; lane < RGV_LANES; lane++) begin
            automatic logic [RGV_WORD_W-1:0] seen = vrf_raw[eg][lane*RGV_WORD_W+:RGV_WORD_W];
            automatic logic [RGV_WORD_W-1:0] live =
                live_q[eg][lane*RGV_WORD_W+:RGV_WORD_W] ^ flips_now[eg][lane*RGV_WORD_W+:RGV_WORD_W];
            automatic logic [RGV_WORD_W-1:0] want =
                restore_image_q[eg][lane*RGV_WORD_W+:RGV_WORD_W] ^ live;
            if (seen !== want && !restore_error) begin
              restore_error = 1'b1;
              restore_error_text = $sformatf(
                  "EG %0d lane %0d holds %010h after the undo-log restore, expected %010h (live deposited bits %010h)",
                  eg, lane, seen, want, live);
            end
          end
        end
      end
    end
  end

  // RECORD UPDATE
  logic [ROB_W-1:0] unit_rob_now[NU];
  always_comb begin
    for (int unit = 0; unit < NU; unit++) begin
      unit_rob_now[unit] = ds_valid[unit] ? ds_rob : unit_rob_q[unit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rob = 0; rob < ROB_DEPTH; rob++) begin
        vector_q[rob]    <= 1'b0;
        in_flight_q[rob] <= 1'b0;
        completed_q[rob] <= 1'b0;
        age_q[rob]       <= 0;
        unit_q[rob]      <= 0;
        op_q[rob]        <= '0;
        kind_q[rob]      <= DEST_NONE;
        base_q[rob]      <= 0;
        width_q[rob]     <= 0;
        first_q[rob]    <= 0;
        vl_q[rob]        <= 0;
        expected_q[rob]  <= '0;
        written_q[rob]   <= '0;
      end
      for (int unit = 0; unit < NU; unit++) unit_rob_q[unit] <= '0;
      for (int unit = 0; unit < NU; unit++) unit_prev_q[unit] <= '0;
      for (int slot = 0; slot < ORDER_DEPTH; slot++) order_rob_q[slot] <= '0;
      dispatches_q    <= 0;
      order_head_q    <= 0;
      order_count_q   <= 0;
      offered_q       <= 1'b0;
      restore_wait_q  <= 1'b0;
      restore_due_q   <= '0;
      sb_double_upset <= 1'b0;
    end else begin
      automatic int unsigned head = order_head_q;
      automatic int unsigned count = order_count_q;

      // writes, then completion, then dispatch of a new instruction
      for (int port = 0; port < NWR; port++) begin
        if (write_counts[port]) begin
          automatic logic [ROB_W-1:0] rob = wp_rob[port*ROB_W+:ROB_W];
          automatic logic [EGA_W-1:0] eg = wp_addr[port*EGA_W+:EGA_W];
          written_q[rob][eg] <= 1'b1;
          before_q[rob][eg]  <= vrf_raw[eg] ^ flips_now[eg];
        end
      end

      for (int unit = 0; unit < NU; unit++) begin
        if (cpl_valid[unit]) begin
          in_flight_q[cpl_rob[unit*ROB_W+:ROB_W]] <= 1'b0;
          completed_q[cpl_rob[unit*ROB_W+:ROB_W]] <= 1'b1;
        end
      end

      if (flush) begin
        for (int rob = 0; rob < ROB_DEPTH; rob++) in_flight_q[rob] <= 1'b0;
      end

      // responses leave the order in allocation order; a trap drops the
      // flushed entries behind it and arms the restore check
      offered_q <= resp_valid_o && !resp_ready_i;
      if (new_offer && count != 0) begin
        if (resp_trap_o) begin
          automatic logic [NEG-1:0] due = '0;
          automatic logic [RAW_EG_W-1:0] image[NEG];
          for (int eg = 0; eg < NEG; eg++) image[eg] = restore_image_q[eg];
          for (int position = int'(count) - 1; position >= 1; position--) begin
            automatic logic [ROB_W-1:0] rob = order_rob_q[(head+position)%ORDER_DEPTH];
            if (vector_q[rob]) begin
              for (int eg = 0; eg < NEG; eg++) begin
                if (written_q[rob][eg]) begin
                  due[eg]   = 1'b1;
                  image[eg] = before_q[rob][eg];
                end
              end
            end
            vector_q[rob] <= 1'b0;
          end
          for (int eg = 0; eg < NEG; eg++) restore_image_q[eg] <= image[eg];
          restore_due_q  <= due;
          restore_wait_q <= 1'b1;
          count = 1;
          if (resp_cause_o == RGV_CAUSE_CTRL_UNCORRECTABLE) sb_double_upset <= 1'b0;
        end
        vector_q[offer_rob] <= 1'b0;
        head  = head + 1;
        count = count - 1;
      end
      if (alloc_valid) begin
        order_rob_q[(head+count)%ORDER_DEPTH] <= rob_tail;
        count = count + 1;
      end
      order_head_q  <= head;
      order_count_q <= count;

      if (restore_wait_q && issue_ready_o && !cmt_restore) restore_wait_q <= 1'b0;

      for (int unit = 0; unit < NU; unit++) begin
        if (ds_valid[unit]) begin
          automatic dest_kind_e kind = dest_kind(unit, ds_op);
          automatic int width = dest_width(unit, ds_op, ds_sew, ds_mop, ds_eew);
          automatic int first = first_element(unit, ds_op, ds_vstart, ds_scalar);
          vector_q[ds_rob]    <= 1'b1;
          in_flight_q[ds_rob] <= 1'b1;
          completed_q[ds_rob] <= 1'b0;
          age_q[ds_rob]       <= dispatches_q;
          unit_q[ds_rob]      <= unit;
          op_q[ds_rob]        <= ds_op;
          kind_q[ds_rob]      <= kind;
          base_q[ds_rob]      <= int'(ds_vd);
          width_q[ds_rob]     <= width;
          first_q[ds_rob]    <= first;
          vl_q[ds_rob]        <= int'(ds_vl);
          expected_q[ds_rob]  <= written_egs(kind, int'(ds_vd), width, first, int'(ds_vl));
          written_q[ds_rob]   <= '0;
        end
      end
      if (ds_valid != '0) dispatches_q <= dispatches_q + 1;
      for (int unit = 0; unit < NU; unit++) unit_rob_q[unit] <= unit_rob_now[unit];
      for (int unit = 0; unit < NU; unit++) begin
        if (ds_valid[unit]) unit_prev_q[unit] <= unit_rob_q[unit];
      end
    end
  end

  a_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_error)
  else $error("cycle %0d: a_write_once failed, the case is printed above", $sampled(cycle));

  a_exactly_once_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_error)
  else $error("cycle %0d: a_exactly_once_at_commit failed, the case is printed above", $sampled(cycle));

  a_trap_restores_younger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restore_error)
  else $error("cycle %0d: a_trap_restores_younger failed, the case is printed above", $sampled(cycle));

  // RECORD CONSISTENCY
  a_dispatch_allocates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_valid != '0 |-> $onehot(ds_valid) && alloc_valid && ds_rob == rob_tail)
  else $error("cycle %0d: dispatch without the ROB allocation of its entry", $sampled(cycle));

  a_response_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_offer |-> !offer_empty)
  else $error("cycle %0d: response with no allocated entry", $sampled(cycle));

  a_order_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count_q <= ROB_DEPTH)
  else $error("cycle %0d: more than %0d entries allocated", $sampled(cycle), ROB_DEPTH);

  // CONSUMER AFTER PRODUCER
  // A micro-op granted in cycle t reads its operands in RD at t+1, from the
  // array, from a chain register loaded by a write at t, or by the early
  // chain from the write at t+1 itself, which then counts as made for it. A
  // suppressed write counts too: its uncorrectable old word kills every
  // micro-op in EX in the next cycle, the early reader's included.
  // Every operand read is checked against the EGs that older in-flight
  // writers still owe, so an unchecked read of the instruction's own
  // destination group is held to the same rule.
  logic [     NU*NRD-1:0] rd_valid_q;
  logic [NU*NRD*EGA_W-1:0] rd_addr_q;
  logic [      ROB_W-1:0] rd_rob_q  [NU];
  logic                   early_read;
  string                  early_read_text;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_addr_q  <= '0;
      for (int unit = 0; unit < NU; unit++) rd_rob_q[unit] <= '0;
    end else begin
      for (int unit = 0; unit < NU; unit++) begin
        for (int slot = 0; slot < NRD; slot++) begin
          rd_valid_q[unit*NRD+slot] <= gr_gnt[unit] && gr_rd_en[unit*NRD+slot];
        end
        rd_rob_q[unit] <= gr_rob[unit*ROB_W+:ROB_W];
      end
      rd_addr_q <= gr_rd_addr;
    end
  end

  always_comb begin
    early_read = 1'b0;
    early_read_text = "";
    for (int unit = 0; unit < NU; unit++) begin
      for (int slot = 0; slot < NRD; slot++) begin
        if (rd_valid_q[unit*NRD+slot]) begin
          automatic int reader = int'(rd_rob_q[unit]);
          automatic int eg = int'(rd_addr_q[(unit*NRD+slot)*EGA_W+:EGA_W]);
          for (int writer = 0; writer < ROB_DEPTH; writer++) begin
            automatic logic landing = 1'b0;
            for (int port = 0; port < NWR; port++) begin
              if (wp_valid[port] && int'(wp_rob[port*ROB_W+:ROB_W]) == writer
                  && int'(wp_addr[port*EGA_W+:EGA_W]) == eg)
                landing = 1'b1;
            end
            if (writer != reader && in_flight_q[writer] && age_q[writer] < age_q[reader]
                && expected_q[writer][eg] && !written_q[writer][eg]
                && !(rd_early[unit*NRD+slot] && landing)) begin
              early_read = 1'b1;
              early_read_text = $sformatf(
                  "unit %0d (ROB %0d) slot %0d reads EG %0d, which ROB %0d has not written yet",
                  unit, reader, slot, eg, writer);
            end
          end
        end
      end
    end
  end

  a_no_early_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_double_upset |-> !early_read)
  else $error("cycle %0d: a_no_early_read failed, the case is printed above", $sampled(cycle));

  // the grant's ROB index names one of the two instructions the unit took
  // last: the older one after a rewind into it, or a load whose writes are
  // still granted when the load-store unit has taken the next load, also in
  // the cycle it takes it
  logic [NU-1:0] grant_rob_ok;
  always_comb begin
    for (int unit = 0; unit < NU; unit++) begin
      grant_rob_ok[unit] = !gr_gnt[unit] || gr_rob[unit*ROB_W+:ROB_W] == unit_rob_now[unit]
          || (!ds_valid[unit] && gr_rob[unit*ROB_W+:ROB_W] == unit_prev_q[unit]
              && in_flight_q[unit_prev_q[unit]])
          || (ds_valid[unit] && gr_rob[unit*ROB_W+:ROB_W] == unit_rob_q[unit]
              && in_flight_q[unit_rob_q[unit]]);
    end
  end

  a_grant_rob :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &grant_rob_ok)
  else $error("cycle %0d: a grant for an instruction that its unit does not hold", $sampled(cycle));

  // The case behind a failure is printed at the edge that samples it,
  // because the assertion's action runs after the record has moved on.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (write_error) $display("rgv_top_chk cycle %0d: %s", cycle, write_error_text);
      if (commit_error) $display("rgv_top_chk cycle %0d: %s", cycle, commit_error_text);
      if (restore_error) $display("rgv_top_chk cycle %0d: %s", cycle, restore_error_text);
      if (early_read && !sb_double_upset) begin
        $display("rgv_top_chk cycle %0d: %s", cycle, early_read_text);
      end
    end
  end

endmodule

bind rgv_top rgv_top_chk u_top_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_valid_i (issue_valid_i),
    .issue_ready_o (issue_ready_o),
    .issue_insn_i  (issue_insn_i),
    .issue_rs1_i   (issue_rs1_i),
    .issue_rs2_i   (issue_rs2_i),
    .issue_tag_i   (issue_tag_i),
    .resp_valid_o  (resp_valid_o),
    .resp_ready_i  (resp_ready_i),
    .resp_trap_o   (resp_trap_o),
    .resp_cause_o  (resp_cause_o),
    .resp_vstart_o (resp_vstart_o),
    .ds_valid      (ds_valid),
    .ds_op         (ds_op),
    .ds_vd         (ds_vd),
    .ds_scalar     (ds_scalar),
    .ds_sew        (ds_sew),
    .ds_vl         (ds_vl),
    .ds_vstart     (ds_vstart),
    .ds_rob        (ds_rob),
    .ds_mop        (ds_mop),
    .ds_eew        (ds_eew),
    .alloc_valid   (alloc_valid),
    .rob_tail      (rob_tail),
    .gr_gnt        (gr_gnt),
    .gr_rd_en      (gr_rd_en),
    .gr_rd_addr    (gr_rd_addr),
    .gr_rob        (gr_rob),
    .wp_valid      (wp_valid),
    .wp_addr       (wp_addr),
    .wp_rob        (wp_rob),
    .rp_wbkill     (rp_wbkill),
    .cpl_valid     (cpl_valid),
    .cpl_rob       (cpl_rob),
    .flush         (flush),
    .cmt_restore   (cmt_restore),
    .vrf_clear_busy(vrf_clear_busy),
    .ul_restore    (ul_restore),
    .ul_restore_addr(ul_restore_addr),
    .rd_early      (u_vrf.rd_early_rd)
);
