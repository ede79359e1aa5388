// AXI handshake, outstanding-limit, fault, write-tail, resend and request checks for the load-store unit.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_lsu_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         gr_req_o,
    input logic [  2:0] gr_rd_en_o,
    input logic [ 20:0] gr_rd_addr_o,
    input logic [  2:0] gr_rd_chk_o,
    input logic         gr_wr_en_o,
    input logic [  6:0] gr_wr_addr_o,
    input logic [  2:0] gr_rob_o,
    input logic [  4:0] gr_prod_o,
    input logic         gr_gnt_i,
    input logic         rp_kill_i,
    input logic         rp_squash_i,
    input logic         flush_i,
    input logic         cpl_valid_o,
    input logic [  2:0] cpl_rob_o,
    input logic         stop_valid_o,
    input logic [  2:0] stop_rob_o,
    input logic [  2:0] rob_head_i,
    input logic         store,
    input logic [  2:0] rob,
    input logic         main_take,
    input logic         ag_start,
    input logic         handoff,
    input logic         tail_busy,
    input logic         tail_keep,
    input logic         tail_cpl_valid,
    input logic         ag_young,
    input logic         young_err,
    input logic         promote_early,
    input logic         old_held,
    input logic [  7:0] block_valid,
    input logic [223:0] block_addr,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);

  localparam int MaxOut = 8;
  localparam logic [2:0] BeatSize = 3'd4;

  // Failed properties so far, read by the testbench at the end of each test.
  int failures = 0;

  logic ar_hs, r_hs, aw_hs, b_hs;
  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs  = m_axi_rvalid && m_axi_rready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;

  // OUTSTANDING TRANSACTIONS
  int rd_out, wr_out;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out <= 0;
      wr_out <= 0;
    end else begin
      rd_out <= rd_out + int'(ar_hs) - int'(r_hs);
      wr_out <= wr_out + int'(aw_hs) - int'(b_hs);
    end
  end

  // Size of each outstanding write, to tell a beat from a single element.
  logic [2:0] size_q[MaxOut*2];
  int size_wr, size_rd;
  logic b_err, single_err, beat_err;
  assign b_err = b_hs && (m_axi_bresp == 2'b10 || m_axi_bresp == 2'b11);
  assign single_err = b_err && (size_q[size_rd] != BeatSize);
  assign beat_err = b_err && (size_q[size_rd] == BeatSize);

  logic fault_known_q, beat_drain_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_wr <= 0;
      size_rd <= 0;
      fault_known_q <= 1'b0;
      beat_drain_q <= 1'b0;
    end else begin
      if (aw_hs) begin
        size_q[size_wr] <= m_axi_awsize;
        size_wr <= (size_wr + 1) % (MaxOut * 2);
      end
      if (b_hs) size_rd <= (size_rd + 1) % (MaxOut * 2);
      if (cpl_valid_o || flush_i) fault_known_q <= 1'b0;
      else if (single_err) fault_known_q <= 1'b1;
      if (beat_err) beat_drain_q <= 1'b1;
      else if (wr_out == 0) beat_drain_q <= 1'b0;
    end
  end

  a_reads_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out <= MaxOut)
  else begin
    $error("more than %0d reads outstanding", MaxOut);
    failures++;
  end

  a_writes_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out <= MaxOut)
  else begin
    $error("more than %0d writes outstanding", MaxOut);
    failures++;
  end

  a_no_read_answer_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_hs |-> rd_out > 0)
  else begin
    $error("read answer accepted with nothing outstanding");
    failures++;
  end

  a_no_write_answer_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_hs |-> wr_out > 0)
  else begin
    $error("write answer accepted with nothing outstanding");
    failures++;
  end

  // NOTHING DURING RESET
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
  else begin
    $error("AXI valid or ready high in reset");
    failures++;
  end

  // PAYLOAD HELD UNTIL ACCEPTED
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ))
  else begin
    $error("AR dropped or changed before it was accepted");
    failures++;
  end

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ))
  else begin
    $error("AW dropped or changed before it was accepted");
    failures++;
  end

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else begin
    $error("W dropped or changed before it was accepted");
    failures++;
  end

  a_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!m_axi_arvalid || (m_axi_arlen == 8'd0 && m_axi_arburst == 2'b01)) &&
      (!m_axi_awvalid || (m_axi_awlen == 8'd0 && m_axi_awburst == 2'b01)) &&
      (!m_axi_wvalid || m_axi_wlast))
  else begin
    $error("transaction is not a single INCR beat");
    failures++;
  end

  // NO WRITE AFTER A KNOWN FAULT
  // After an error on a single element no new write starts until the instruction
  // completes, and after an error on a beat none starts before every write is answered.
  a_no_write_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fault_known_q || single_err) && !m_axi_awvalid && !cpl_valid_o && !flush_i |=> !m_axi_awvalid)
  else begin
    $error("write issued after a known fault");
    failures++;
  end

  a_no_write_while_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_drain_q || beat_err) && !m_axi_awvalid && !flush_i |=> !m_axi_awvalid)
  else begin
    $error("write issued while answers of a failed beat are collected");
    failures++;
  end

  // NO TRANSFER PAST A STOP POINT
  // A read first offered after the flush cycle would belong to an answered instruction.
  a_no_read_offered_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i ##1 m_axi_arvalid |-> $past(m_axi_arvalid && !m_axi_arready))
  else begin
    $error("read offered for the first time after the flush cycle");
    failures++;
  end

  // A store sends nothing in a cycle in which it offers its stop point. While the tail is busy,
  // the writes are the tail's and commit does not take the younger store's stop point.
  a_no_write_after_stop_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_valid_o && store && !tail_busy && !m_axi_awvalid |=> !m_axi_awvalid)
  else begin
    $error("store write offered right after the store offered its stop point");
    failures++;
  end

  // WRITE TAIL
  logic [2:0] tail_rob_q;
  logic tail_failed_q;  // a retry of the tail was answered with an error
  logic resend_out_q;  // a resent beat of the tail is unanswered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_rob_q <= '0;
      tail_failed_q <= 1'b0;
      resend_out_q <= 1'b0;
    end else begin
      if (handoff) tail_rob_q <= rob;
      if (!tail_busy) tail_failed_q <= 1'b0;
      else if (single_err && !tail_keep) tail_failed_q <= 1'b1;
      if (b_hs) resend_out_q <= 1'b0;
      if (aw_hs && tail_busy && m_axi_awsize == BeatSize) resend_out_q <= 1'b1;
    end
  end

  a_handoff_free_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff |-> store && !tail_busy && rob == rob_head_i && !flush_i)
  else begin
    $error("store handed to the write tail while the tail is busy or the store is not the oldest");
    failures++;
  end

  a_tail_no_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_busy && stop_valid_o |-> stop_rob_o != tail_rob_q)
  else begin
    $error("stop point offered for the store in the write tail");
    failures++;
  end

  a_tail_not_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_busy |-> !flush_i)
  else begin
    $error("flush while the write tail holds a store");
    failures++;
  end

  a_tail_cpl_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_cpl_valid |-> cpl_valid_o && tail_busy && cpl_rob_o == tail_rob_q)
  else begin
    $error("write tail completion lost or for another instruction");
    failures++;
  end

  a_channel_not_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_busy |-> !main_take)
  else begin
    $error("main context took a write while the write tail owns the channel");
    failures++;
  end

  a_tail_quiet_collecting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_keep |-> !m_axi_awvalid)
  else begin
    $error("write offered while the write tail collects responses");
    failures++;
  end

  a_tail_none_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_failed_q && !m_axi_awvalid |=> !m_axi_awvalid)
  else begin
    $error("write tail sent a write after a retry was answered with an error");
    failures++;
  end

  // A resent beat goes out alone and waits for its answer.
  a_tail_resend_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (resend_out_q |-> !m_axi_awvalid) and
      (aw_hs && tail_busy && m_axi_awsize == BeatSize |-> wr_out == 0))
  else begin
    $error("write tail resend overlaps another write");
    failures++;
  end

  // READ HOLD
  // A read offered for the first time never shares a 16-byte block with a valid tracking
  // entry or with a write on the bus.
  logic [27:0] out_block_q[MaxOut*2];
  logic ar_offered_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_offered_q <= 1'b0;
    else begin
      ar_offered_q <= m_axi_arvalid && !m_axi_arready;
      if (aw_hs) out_block_q[size_wr] <= m_axi_awaddr[31:4];
    end
  end

  logic queue_hit, bus_hit;
  always_comb begin
    queue_hit = 1'b0;
    bus_hit   = 1'b0;
    for (int slot = 0; slot < MaxOut; slot++) begin
      if (block_valid[slot] && block_addr[slot*28+:28] == m_axi_araddr[31:4]) queue_hit = 1'b1;
    end
    for (int k = 0; k < MaxOut * 2; k++) begin
      if (k < wr_out && out_block_q[(size_rd+k)%(MaxOut*2)] == m_axi_araddr[31:4]) bus_hit = 1'b1;
    end
  end

  a_read_held_by_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid && !ar_offered_q |-> !queue_hit && !bus_hit)
  else begin
    $error("read offered in the block of an unanswered or unresolved write");
    failures++;
  end

  // NO BEAT ANSWERED OKAY WRITTEN AGAIN
  // The record holds the beats of the current store answered OKAY, counted in 16-byte blocks
  // from its first beat, the lowest it sends. It is cleared when the store takes its first
  // write, by which time every write of the older store has been answered.
  localparam int Beats = 33;
  logic fresh_q;  // the current instruction has taken no write yet
  logic base_known_q;
  logic [27:0] base_block_q;
  logic [Beats-1:0] ok_beats_q;
  logic [27:0] aw_beat, b_beat;
  assign aw_beat = m_axi_awaddr[31:4] - base_block_q;
  assign b_beat  = out_block_q[size_rd] - base_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      base_known_q <= 1'b0;
      base_block_q <= '0;
      ok_beats_q <= '0;
    end else begin
      if (ag_start) fresh_q <= 1'b1;
      else if (main_take) fresh_q <= 1'b0;
      if (main_take && fresh_q) begin
        base_known_q <= 1'b0;
        ok_beats_q   <= '0;
      end else begin
        if (aw_hs && m_axi_awsize == BeatSize && !base_known_q) begin
          base_known_q <= 1'b1;
          base_block_q <= m_axi_awaddr[31:4];
        end
        if (b_hs && !b_err && size_q[size_rd] == BeatSize && base_known_q && b_beat < 28'(Beats))
          ok_beats_q[b_beat[5:0]] <= 1'b1;
      end
    end
  end

  a_okay_beat_not_again :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_hs && m_axi_awsize == BeatSize && base_known_q && aw_beat < 28'(Beats) |->
      !ok_beats_q[aw_beat[5:0]])
  else begin
    $error("store beat written again after it was answered OKAY");
    failures++;
  end

  // REQUESTS
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_gnt_i && !rp_kill_i && !rp_squash_i && !flush_i |=>
      gr_req_o && $stable(
      gr_rd_en_o
  ) && $stable(
      gr_rd_addr_o
  ) && $stable(
      gr_rd_chk_o
  ) && $stable(
      gr_wr_en_o
  ) && $stable(
      gr_wr_addr_o
  ) && $stable(
      gr_rob_o
  ) && $stable(
      gr_prod_o
  ))
  else begin
    $error("request changed or dropped before its grant");
    failures++;
  end

  // LOADS BACK TO BACK
  a_young_behind_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ag_young |-> !store)
  else begin
    $error("the address generator forms a younger load's reads behind a store");
    failures++;
  end

  a_young_error_holds_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) young_err |-> !m_axi_rready)
  else begin
    $error("an answer was taken behind the younger load's held error");
    failures++;
  end

  // The older load's completion comes before the younger's.
  logic [2:0] old_rob_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) old_rob_q <= '0;
    else if (promote_early) old_rob_q <= gr_rob_o;
  end

  a_older_completes_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      old_held && cpl_valid_o && !tail_cpl_valid |-> cpl_rob_o == old_rob_q)
  else begin
    $error("a completion overtook the older load whose last writes are in flight");
    failures++;
  end

  a_write_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_req_o && gr_wr_en_o |-> gr_rd_en_o == 3'b000)
  else begin
    $error("a write micro-op also reads");
    failures++;
  end

endmodule

bind rgv_lsu rgv_lsu_chk u_lsu_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .gr_req_o     (gr_req_o),
    .gr_rd_en_o   (gr_rd_en_o),
    .gr_rd_addr_o (gr_rd_addr_o),
    .gr_rd_chk_o  (gr_rd_chk_o),
    .gr_wr_en_o   (gr_wr_en_o),
    .gr_wr_addr_o (gr_wr_addr_o),
    .gr_rob_o     (gr_rob_o),
    .gr_prod_o    (gr_prod_o),
    .gr_gnt_i     (gr_gnt_i),
    .rp_kill_i    (rp_kill_i),
    .rp_squash_i  (rp_squash_i),
    .flush_i      (flush_i),
    .cpl_valid_o  (cpl_valid_o),
    .cpl_rob_o    (cpl_rob_o),
    .stop_valid_o (stop_valid_o),
    .stop_rob_o   (stop_rob_o),
    .rob_head_i   (rob_head_i),
    .store        (store),
    .rob          (rob),
    .main_take    (ag_take && store),
    .ag_start     (ag_start),
    .handoff      (handoff),
    .tail_busy    (tail_busy),
    .tail_keep    (u_axi.tail_keep),
    .tail_cpl_valid(tail_cpl_valid),
    .ag_young     (ag_young),
    .young_err    (young_err),
    .promote_early(promote_early),
    .old_held     (old_held),
    .block_valid  (u_axi.block_valid),
    .block_addr   (u_axi.block_addr),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
