// Entry states, release order and exactly-once release of the store buffer.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_stb_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [40:0] stb_control,
    input logic        stb_control_differ,
    input logic        lu_result_differ,
    input logic [ 7:0] stb_addr_bad,
    input logic        alloc_now,
    input logic        confirm_now,
    input logic        commit_now,
    input logic        send_take,
    input logic        free_now,
    input logic        axi_st_valid_i,
    input logic        cmp_data_ev_i,
    input logic        cmp_data_we_i,
    input logic        rec_src_any_i,
    input logic        rec_run_i,
    input logic        rec_stop_i,
    input logic        rec_fatal_i,
    input logic        order_err_o,
    input logic        full_o,
    input logic [ 3:0] used_o,
    input logic [ 7:0] busy_o,
    input logic        ue_o,
    input logic        axi_lu_valid_i,
    input logic        lu_valid_o,
    input logic [ 1:0] lu_kind_o,
    input logic [ 7:0] lu_hits_o,
    input logic        wr_valid_o,
    input logic        axi_wr_take_i,
    input logic        axi_b_valid_i
);

  `include "rgv_lks_defs.vh"

  // TESTBENCH SWITCHES
  // The unit's upset test deposits throughout its run and passes +lks_upsets,
  // which turns off the checks on stored copies and words for the whole run.
  bit upsets_allowed;
  initial upsets_allowed = $test$plusargs("lks_upsets");

  // The testbench sets these around a deposit that breaks the check on purpose.
  bit copy_upset = '0;  // a deposit into one copy, until the copies agree again
  bit addr_upset = '0;  // a deposit into the address word of an entry in use, until it is repaired or freed
  bit double_upset = '0;  // a double-bit deposit into an entry in use, until the word is rewritten or freed

  // VOTED STATE
  logic [2:0] state[8];
  logic [2:0] head;
  logic [2:0] send;
  logic [2:0] commit;
  logic [2:0] confirm;
  logic [2:0] tail;
  always_comb begin
    for (int e = 0; e < 8; e++) state[e] = stb_control[3*e+:3];
    head    = stb_control[24+:3];
    send    = stb_control[27+:3];
    commit  = stb_control[30+:3];
    confirm = stb_control[33+:3];
    tail    = stb_control[36+:3];
  end

  // Walking from the head, the states never rise: sent, committed,
  // confirmed, pending, then free.
  logic ordered;
  int   count_sent;
  int   count_committed;
  int   count_confirmed;
  int   count_pending;
  int   count_used;
  always_comb begin
    ordered = 1'b1;
    count_sent = 0;
    count_committed = 0;
    count_confirmed = 0;
    count_pending = 0;
    for (int age = 0; age < 8; age++) begin
      logic [2:0] here;
      here = state[head+3'(age)];
      if (age > 0 && here > state[head+3'(age-1)]) ordered = 1'b0;
      if (here > LKS_STB_SENT) ordered = 1'b0;
      count_sent += int'(here == LKS_STB_SENT);
      count_committed += int'(here == LKS_STB_COMMITTED);
      count_confirmed += int'(here == LKS_STB_CONFIRMED);
      count_pending += int'(here == LKS_STB_PENDING);
    end
    count_used = count_sent + count_committed + count_confirmed + count_pending;
  end

  a_states_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ordered)
  else $error("store-buffer states out of age order");

  a_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send == head + 3'(count_sent) && commit == send + 3'(count_committed) &&
      confirm == commit + 3'(count_confirmed) && tail == confirm + 3'(count_pending))
  else $error("store-buffer pointers disagree with the entry states");

  a_commit_state_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stb_control[39] == (state[commit] == LKS_STB_PENDING) &&
      stb_control[40] == (state[commit] == LKS_STB_CONFIRMED))
  else $error("kept state at the commit pointer disagrees with the entry");

  a_sent_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_sent <= LKS_WR_OUTSTANDING)
  else $error("more than four entries sent");

  a_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(used_o) == count_used && full_o == (count_used == 8) &&
      $countones(
      busy_o
  ) == count_used)
  else $error("store-buffer status disagrees with the entry states");

  // ENTRY LIFE
  // free, pending, confirmed, committed, sent, free, or pending or confirmed
  // to free on a stop
  for (genvar e = 0; e < 8; e++) begin : g_life
    a_from_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state[e] == LKS_STB_FREE |=> state[e] inside {LKS_STB_FREE, LKS_STB_PENDING})
    else $error("entry %0d left free other than to pending", e);

    a_from_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state[e] == LKS_STB_PENDING && !rec_stop_i
        |=> state[e] inside {LKS_STB_PENDING, LKS_STB_CONFIRMED, LKS_STB_COMMITTED})
    else $error("entry %0d left pending wrongly", e);

    a_from_confirmed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state[e] == LKS_STB_CONFIRMED && !rec_stop_i
        |=> state[e] inside {LKS_STB_CONFIRMED, LKS_STB_COMMITTED})
    else $error("entry %0d left confirmed wrongly", e);

    a_discard :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_stop_i && state[e] inside {LKS_STB_PENDING, LKS_STB_CONFIRMED} |=> state[e] == LKS_STB_FREE)
    else $error("entry %0d kept through a stop", e);

    a_from_committed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state[e] == LKS_STB_COMMITTED |=> state[e] inside {LKS_STB_COMMITTED, LKS_STB_SENT})
    else $error("committed entry %0d not kept until sent", e);

    a_from_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state[e] == LKS_STB_SENT |=> state[e] inside {LKS_STB_SENT, LKS_STB_FREE})
    else $error("sent entry %0d left other than to free", e);
  end

  // EVENTS AND HANDSHAKES
  a_store_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_st_valid_i |-> !full_o && rec_run_i)
  else $error("store offered to a full buffer or while not running");

  a_confirm_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_data_ev_i && cmp_data_we_i && !rec_src_any_i && !rec_stop_i |-> state[confirm] == LKS_STB_PENDING)
  else $error("store data event without a pending entry");

  a_commit_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_now |-> state[commit] == LKS_STB_CONFIRMED || (confirm_now && confirm == commit))
  else $error("commit of an entry that is not confirmed");

  a_order_err_no_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_err_o |-> !commit_now)
  else $error("store-order mismatch with a commit");

  a_send_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> state[send] == LKS_STB_COMMITTED)
  else $error("entry offered for sending before it is committed");

  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wr_take_i |-> wr_valid_o)
  else $error("entry taken while none is offered");

  a_no_send_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_fatal_i |-> !wr_valid_o)
  else $error("entry offered after the fatal error");

  a_b_frees_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_b_valid_i |-> state[head] == LKS_STB_SENT && free_now)
  else $error("B response without a sent entry");

  // EXACTLY-ONCE RELEASE
  // An entry is taken for sending at most once between two allocations.
  logic [7:0] released;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released <= '0;
    end else begin
      if (send_take) released[send] <= 1'b1;
      if (alloc_now) released[tail] <= 1'b0;
    end
  end

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_take |-> !released[send])
  else $error("entry %0d released twice", send);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_now |-> state[tail] == LKS_STB_FREE)
  else $error("allocation into an entry in use");

  // LOOKUP
  a_lookup_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_lu_valid_i |=> lu_valid_o)
  else $error("lookup without a result");

  a_lookup_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axi_lu_valid_i |=> !lu_valid_o && lu_kind_o == LKS_LOOKUP_MISS && lu_hits_o == '0)
  else $error("lookup result without a lookup");

  a_lookup_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lu_valid_o |-> (lu_kind_o == LKS_LOOKUP_MISS) == (lu_hits_o == '0) && lu_kind_o != 2'd3)
  else $error("lookup kind disagrees with its hits");

  // STORED COPIES AND WORDS
  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upsets_allowed || copy_upset) !stb_control_differ && !lu_result_differ)
  else $error("store-buffer state or lookup result copies disagree");

  a_addresses_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upsets_allowed || addr_upset) (stb_addr_bad & busy_o) == '0)
  else $error("store-buffer address word fails its check");

  a_no_uncorrectable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upsets_allowed || double_upset) !ue_o)
  else $error("uncorrectable store-buffer word");

endmodule

bind rgv_lks_stb rgv_lks_stb_chk u_stb_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .stb_control       (stb_control),
    .stb_control_differ(stb_control_differ),
    .lu_result_differ  (lu_result_differ),
    .stb_addr_bad      (stb_addr_bad),
    .alloc_now         (alloc_now),
    .confirm_now       (confirm_now),
    .commit_now        (commit_now),
    .send_take         (send_take),
    .free_now          (free_now),
    .axi_st_valid_i    (axi_st_valid_i),
    .cmp_data_ev_i     (cmp_data_ev_i),
    .cmp_data_we_i     (cmp_data_we_i),
    .rec_src_any_i     (rec_src_any_i),
    .rec_run_i         (rec_run_i),
    .rec_stop_i        (rec_stop_i),
    .rec_fatal_i       (rec_fatal_i),
    .order_err_o       (order_err_o),
    .full_o            (full_o),
    .used_o            (used_o),
    .busy_o            (busy_o),
    .ue_o              (ue_o),
    .axi_lu_valid_i    (axi_lu_valid_i),
    .lu_valid_o        (lu_valid_o),
    .lu_kind_o         (lu_kind_o),
    .lu_hits_o         (lu_hits_o),
    .wr_valid_o        (wr_valid_o),
    .axi_wr_take_i     (axi_wr_take_i),
    .axi_b_valid_i     (axi_b_valid_i)
);
