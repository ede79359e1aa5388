// Store buffer: eight SECDED entries in voted states, forwarding lookup, scrub and in-order release.
`include "rgv_lks_widths.vh"

module rgv_lks_stb (
    input wire clk_i,
    input wire rst_ni,

    // store accepted on the data port
    input wire axi_st_valid_i,
    input wire [`LKS_WADDR_W-1:0] axi_st_waddr_i,
    input wire [`LKS_BE_W-1:0] axi_st_be_i,
    input wire [`LKS_XLEN-1:0] axi_st_data_i,
    input wire axi_st_parity_i,  // even parity over word address, byte enables and data
    output wire parity_err_o,

    // compare events
    input  wire cmp_data_ev_i,
    input  wire cmp_data_we_i,
    input  wire cmp_retire_ev_i,
    input  wire cmp_rt_store_i,
    output wire order_err_o,

    // recovery
    input wire rec_src_any_i,
    input wire rec_run_i,
    input wire rec_stop_i,
    input wire rec_fatal_i,

    // status
    output wire                      full_o,
    output wire [`LKS_STB_CNT_W-1:0] used_o,
    output wire [`LKS_STB_DEPTH-1:0] busy_o,      // entries not free
    output wire                      ue_o,
    output wire                      corrected_o,

    // lookup beside the read on AR, result in the next cycle
    input  wire                      axi_lu_valid_i,
    input  wire [  `LKS_WADDR_W-1:0] axi_lu_waddr_i,
    input  wire [     `LKS_BE_W-1:0] axi_lu_be_i,
    input  wire [`LKS_STB_DEPTH-1:0] axi_lu_older_i,  // entries allocated before the read
    output wire                      lu_valid_o,
    output wire [ `LKS_LOOKUP_W-1:0] lu_kind_o,
    output wire [     `LKS_XLEN-1:0] lu_data_o,
    output wire [`LKS_STB_DEPTH-1:0] lu_hits_o,

    // oldest committed entry, corrected
    output wire                    wr_valid_o,
    output wire [`LKS_WADDR_W-1:0] wr_waddr_o,
    output wire [   `LKS_BE_W-1:0] wr_be_o,
    output wire [   `LKS_XLEN-1:0] wr_data_o,
    input  wire                    axi_wr_take_i,

    // write response
    input  wire                 axi_b_valid_i,
    output wire [`LKS_XLEN-1:0] b_addr_o
);

  `include "rgv_lks_defs.vh"

  // VOTED STATE LAYOUT
  // Entry E's state in bits 3E+2:3E, then the head, send, commit, confirm
  // and tail pointers, three bits each, and whether the entry at the commit
  // pointer is pending or confirmed.
  localparam integer STATES_W = LKS_STB_DEPTH * LKS_STB_STATE_W;
  localparam integer HEAD_LSB = STATES_W;
  localparam integer SEND_LSB = HEAD_LSB + LKS_STB_IDX_W;
  localparam integer COMMIT_LSB = SEND_LSB + LKS_STB_IDX_W;
  localparam integer CONFIRM_LSB = COMMIT_LSB + LKS_STB_IDX_W;
  localparam integer TAIL_LSB = CONFIRM_LSB + LKS_STB_IDX_W;
  localparam integer AT_COMMIT_LSB = TAIL_LSB + LKS_STB_IDX_W;
  localparam integer CONTROL_W = AT_COMMIT_LSB + 2;
  localparam integer SCRUB_W = LKS_STB_IDX_W + 1;  // entry, then data (0) or address (1)
  localparam [LKS_STB_IDX_W-1:0] ONE = 1;

  wire [CONTROL_W-1:0] stb_control;
  wire [CONTROL_W-1:0] stb_control_d;
  // Read by the checker, which reports copies that disagree outside upset tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire stb_control_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  rgv_lks_tmr #(
      .W(CONTROL_W)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(stb_control_d),
      .q_o(stb_control),
      .differ_o(stb_control_differ)
  );

  wire [LKS_STB_IDX_W-1:0] stb_head = stb_control[HEAD_LSB+:LKS_STB_IDX_W];
  wire [LKS_STB_IDX_W-1:0] stb_send = stb_control[SEND_LSB+:LKS_STB_IDX_W];
  wire [LKS_STB_IDX_W-1:0] stb_commit = stb_control[COMMIT_LSB+:LKS_STB_IDX_W];
  wire [LKS_STB_IDX_W-1:0] stb_confirm = stb_control[CONFIRM_LSB+:LKS_STB_IDX_W];
  wire [LKS_STB_IDX_W-1:0] stb_tail = stb_control[TAIL_LSB+:LKS_STB_IDX_W];

  wire [LKS_STB_STATE_W-1:0] stb_state[0:LKS_STB_DEPTH-1];
  wire [LKS_WORD_W-1:0] stb_data[0:LKS_STB_DEPTH-1];
  wire [LKS_SADDR_W-1:0] stb_addr[0:LKS_STB_DEPTH-1];
  wire [LKS_STB_DEPTH-1:0] stb_addr_bad;
  wire [LKS_STB_DEPTH-1:0] stb_data_single;
  wire [LKS_STB_DEPTH-1:0] stb_data_double;
  wire [LKS_STB_DEPTH-1:0] stb_addr_single;
  wire [LKS_STB_DEPTH-1:0] stb_addr_double;
  wire [LKS_STB_DEPTH-1:0] stb_busy;

  // STORE ENCODE
  wire [LKS_WORD_W-1:0] st_data_word;
  wire [LKS_SADDR_W-1:0] st_addr_word;

  rgv_lks_secded_enc #(
      .DATA_W(LKS_XLEN)
  ) u_st_data_enc (
      .data_i(axi_st_data_i),
      .word_o(st_data_word)
  );

  rgv_lks_secded_enc #(
      .DATA_W(LKS_SADDR_DATA_W)
  ) u_st_addr_enc (
      .data_i({axi_st_be_i, axi_st_waddr_i}),
      .word_o(st_addr_word)
  );

  assign parity_err_o = axi_st_valid_i && (^{axi_st_parity_i, axi_st_be_i, axi_st_waddr_i, axi_st_data_i});

  // STATUS
  reg [LKS_STB_CNT_W-1:0] stb_used;
  integer count_index;
  always @* begin
    stb_used = {LKS_STB_CNT_W{1'b0}};
    for (count_index = 0; count_index < LKS_STB_DEPTH; count_index = count_index + 1) begin
      stb_used = stb_used + {{LKS_STB_CNT_W - 1{1'b0}}, stb_busy[count_index]};
    end
  end

  assign busy_o  = stb_busy;
  assign used_o  = stb_used;
  assign full_o  = &stb_busy;

  // SEND
  // The entry is corrected on the way out, and the corrected words are what
  // a write-back stores.
  wire [LKS_WORD_W-1:0] send_data_word;
  wire [LKS_SADDR_W-1:0] send_addr_word;
  // The flags come from every entry's own check below, ahead of the send
  // pointer's multiplexer, which keeps the decoder off the paths from the
  // send to the AXI manager and to the recovery unit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire send_data_single_unused;
  wire send_data_double_unused;
  wire send_addr_single_unused;
  wire send_addr_double_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  rgv_lks_secded_fix #(
      .DATA_W(LKS_XLEN)
  ) u_send_data_fix (
      .word_i  (stb_data[stb_send]),
      .word_o  (send_data_word),
      .single_o(send_data_single_unused),
      .double_o(send_data_double_unused)
  );

  rgv_lks_secded_fix #(
      .DATA_W(LKS_SADDR_DATA_W)
  ) u_send_addr_fix (
      .word_i  (stb_addr[stb_send]),
      .word_o  (send_addr_word),
      .single_o(send_addr_single_unused),
      .double_o(send_addr_double_unused)
  );

  wire [LKS_XLEN-1:0] send_data = send_data_word[LKS_XLEN-1:0];
  wire [LKS_SADDR_DATA_W-1:0] send_addr = send_addr_word[LKS_SADDR_DATA_W-1:0];

  wire send_committed = stb_state[stb_send] == LKS_STB_COMMITTED;
  wire send_double = stb_data_double[stb_send] || stb_addr_double[stb_send];
  wire send_single = stb_data_single[stb_send] || stb_addr_single[stb_send];
  wire [LKS_STB_IDX_W-1:0] sent_count = stb_send - stb_head;
  wire sent_room = sent_count < LKS_WR_OUTSTANDING[LKS_STB_IDX_W-1:0];

  assign wr_valid_o = send_committed && !send_double && sent_room && !rec_fatal_i;
  assign wr_waddr_o = send_addr[LKS_WADDR_W-1:0];
  assign wr_be_o = send_addr[LKS_SADDR_DATA_W-1:LKS_WADDR_W];
  assign wr_data_o = send_data;

  // Corrected words of a taken entry are written back, so the scrub does not count them again.
  wire send_take = axi_wr_take_i && wr_valid_o;
  wire send_fix = send_take && send_single;

  // EVENTS
  // A store retirement needs its entry confirmed, now or in this cycle. The
  // check takes the data event before the rollback gate, because the gate
  // itself depends on the result. States fall in age order, so a pending
  // entry at the commit pointer is also the one that a data event confirms.
  // The state at the commit pointer is kept in the voted register, which
  // keeps the pointer's multiplexer off this path into the recovery unit.
  wire events_on = !rec_src_any_i && !rec_stop_i;
  wire confirm_pending = stb_state[stb_confirm] == LKS_STB_PENDING;
  wire confirm_raw = cmp_data_ev_i && cmp_data_we_i && confirm_pending;
  wire commit_pending = stb_control[AT_COMMIT_LSB];
  wire commit_confirmed = stb_control[AT_COMMIT_LSB+1];
  wire commit_ready = commit_confirmed || (cmp_data_ev_i && cmp_data_we_i && commit_pending);
  wire commit_raw = cmp_retire_ev_i && cmp_rt_store_i;

  wire confirm_now = confirm_raw && events_on;
  wire commit_now = commit_raw && commit_ready && events_on;
  wire alloc_now = axi_st_valid_i && rec_run_i && !full_o;
  wire free_now = axi_b_valid_i && stb_state[stb_head] == LKS_STB_SENT;

  assign order_err_o = commit_raw && !commit_ready;

  // NEXT CONTROL STATE
  reg [STATES_W-1:0] states_d;
  integer next_index;
  always @* begin
    for (next_index = 0; next_index < LKS_STB_DEPTH; next_index = next_index + 1) begin
      states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = stb_state[next_index];
      if (alloc_now && stb_tail == next_index[LKS_STB_IDX_W-1:0]) begin
        states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = LKS_STB_PENDING;
      end
      if (confirm_now && stb_confirm == next_index[LKS_STB_IDX_W-1:0]) begin
        states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = LKS_STB_CONFIRMED;
      end
      if (commit_now && stb_commit == next_index[LKS_STB_IDX_W-1:0]) begin
        states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = LKS_STB_COMMITTED;
      end
      if (send_take && stb_send == next_index[LKS_STB_IDX_W-1:0]) begin
        states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = LKS_STB_SENT;
      end
      if (free_now && stb_head == next_index[LKS_STB_IDX_W-1:0]) begin
        states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = LKS_STB_FREE;
      end
      if (rec_stop_i && (stb_state[next_index] == LKS_STB_PENDING ||
                         stb_state[next_index] == LKS_STB_CONFIRMED)) begin
        states_d[next_index*LKS_STB_STATE_W+:LKS_STB_STATE_W] = LKS_STB_FREE;
      end
    end
  end

  // A stop rewinds allocation to the oldest uncommitted entry.
  wire [LKS_STB_IDX_W-1:0] commit_d = stb_commit + (commit_now ? ONE : {LKS_STB_IDX_W{1'b0}});
  wire [LKS_STB_IDX_W-1:0] confirm_d = rec_stop_i ? commit_d :
      stb_confirm + (confirm_now ? ONE : {LKS_STB_IDX_W{1'b0}});
  wire [LKS_STB_IDX_W-1:0] tail_d = rec_stop_i ? commit_d :
      stb_tail + (alloc_now ? ONE : {LKS_STB_IDX_W{1'b0}});
  wire [LKS_STB_IDX_W-1:0] head_d = stb_head + (free_now ? ONE : {LKS_STB_IDX_W{1'b0}});
  wire [LKS_STB_IDX_W-1:0] send_d = stb_send + (send_take ? ONE : {LKS_STB_IDX_W{1'b0}});

  // state of the entry at the next commit pointer
  wire [LKS_STB_IDX_W-1:0] commit_after = stb_commit + ONE;
  reg [LKS_STB_STATE_W-1:0] at_commit_stay;
  reg [LKS_STB_STATE_W-1:0] at_commit_step;
  integer at_index;
  always @* begin
    at_commit_stay = LKS_STB_FREE;
    at_commit_step = LKS_STB_FREE;
    for (at_index = 0; at_index < LKS_STB_DEPTH; at_index = at_index + 1) begin
      if (stb_commit == at_index[LKS_STB_IDX_W-1:0]) begin
        at_commit_stay = states_d[at_index*LKS_STB_STATE_W+:LKS_STB_STATE_W];
      end
      if (commit_after == at_index[LKS_STB_IDX_W-1:0]) begin
        at_commit_step = states_d[at_index*LKS_STB_STATE_W+:LKS_STB_STATE_W];
      end
    end
  end

  wire [LKS_STB_STATE_W-1:0] at_commit_d = commit_now ? at_commit_step : at_commit_stay;

  assign stb_control_d = {
    at_commit_d == LKS_STB_CONFIRMED,
    at_commit_d == LKS_STB_PENDING,
    tail_d,
    confirm_d,
    commit_d,
    send_d,
    head_d,
    states_d
  };

  // SCRUB
  // One word is read in every cycle and checked from a register in the
  // next. A word written in the same cycle is taken as written, so the
  // check never writes an old value back over it. Free entries are passed
  // over, since allocation rewrites both of their words.
  reg [SCRUB_W-1:0] scrub_q;
  reg scrub_check_q;  // the word read in the last cycle is checked in this one
  reg [SCRUB_W-1:0] scrub_check_at_q;
  reg [LKS_SADDR_W-1:0] scrub_word_q;  // a data word sits in the low bits
  wire [LKS_STB_IDX_W-1:0] scrub_read_entry = scrub_q[SCRUB_W-1:1];
  wire scrub_read_alloc = alloc_now && stb_tail == scrub_read_entry;
  wire scrub_read_send = send_fix && stb_send == scrub_read_entry;
  reg [LKS_WORD_W-1:0] scrub_read_data;
  reg [LKS_SADDR_W-1:0] scrub_read_addr;

  always @* begin
    if (scrub_read_alloc) begin
      scrub_read_data = st_data_word;
      scrub_read_addr = st_addr_word;
    end else if (scrub_read_send) begin
      scrub_read_data = send_data_word;
      scrub_read_addr = send_addr_word;
    end else begin
      scrub_read_data = stb_data[scrub_read_entry];
      scrub_read_addr = stb_addr[scrub_read_entry];
    end
  end
  wire [LKS_STB_IDX_W-1:0] scrub_entry = scrub_check_at_q[SCRUB_W-1:1];
  wire scrub_addr_side = scrub_check_at_q[0];
  wire scrub_data_single;
  wire scrub_data_double;
  wire scrub_addr_single;
  wire scrub_addr_double;
  wire [LKS_WORD_W-1:0] scrub_data_word;
  wire [LKS_SADDR_W-1:0] scrub_addr_word;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= {SCRUB_W{1'b0}};
      scrub_check_q <= 1'b0;
      scrub_check_at_q <= {SCRUB_W{1'b0}};
      scrub_word_q <= {LKS_SADDR_W{1'b0}};
    end else begin
      scrub_check_q <= 1'b1;
      scrub_q <= scrub_q + {{SCRUB_W - 1{1'b0}}, 1'b1};
      scrub_check_at_q <= scrub_q;
      scrub_word_q <= scrub_q[0] ? scrub_read_addr : {{LKS_SADDR_W - LKS_WORD_W{1'b0}}, scrub_read_data};
    end
  end

  rgv_lks_secded_fix #(
      .DATA_W(LKS_XLEN)
  ) u_scrub_data_fix (
      .word_i  (scrub_word_q[LKS_WORD_W-1:0]),
      .word_o  (scrub_data_word),
      .single_o(scrub_data_single),
      .double_o(scrub_data_double)
  );

  rgv_lks_secded_fix #(
      .DATA_W(LKS_SADDR_DATA_W)
  ) u_scrub_addr_fix (
      .word_i  (scrub_word_q),
      .word_o  (scrub_addr_word),
      .single_o(scrub_addr_single),
      .double_o(scrub_addr_double)
  );

  // A send write-back of the same entry in this cycle wins and counts the correction.
  wire scrub_live = scrub_check_q && stb_busy[scrub_entry] && !(send_fix && stb_send == scrub_entry);
  wire scrub_fix_data = scrub_live && !scrub_addr_side && scrub_data_single;
  wire scrub_fix_addr = scrub_live && scrub_addr_side && scrub_addr_single;
  wire scrub_double = scrub_live && (scrub_addr_side ? scrub_addr_double : scrub_data_double);

  // ENTRIES
  genvar entry;
  generate
    for (entry = 0; entry < LKS_STB_DEPTH; entry = entry + 1) begin : g_entry
      localparam [LKS_STB_IDX_W-1:0] INDEX = entry;

      reg  [ LKS_WORD_W-1:0] data_q;
      reg  [LKS_SADDR_W-1:0] addr_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          data_q <= {LKS_WORD_W{1'b0}};
          addr_q <= {LKS_SADDR_W{1'b0}};
        end else if (alloc_now && stb_tail == INDEX) begin
          data_q <= st_data_word;
          addr_q <= st_addr_word;
        end else if (send_fix && stb_send == INDEX) begin
          data_q <= send_data_word;
          addr_q <= send_addr_word;
        end else if (scrub_entry == INDEX) begin
          if (scrub_fix_data) data_q <= scrub_data_word;
          if (scrub_fix_addr) addr_q <= scrub_addr_word;
        end
      end

      // CHECKS
      // Only the flags are used, so synthesis keeps just the syndromes.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LKS_WORD_W-1:0] data_fixed;
      wire [LKS_SADDR_W-1:0] addr_fixed;
      /* verilator lint_on UNUSEDSIGNAL */

      rgv_lks_secded_fix #(
          .DATA_W(LKS_XLEN)
      ) u_data_check (
          .word_i  (data_q),
          .word_o  (data_fixed),
          .single_o(stb_data_single[entry]),
          .double_o(stb_data_double[entry])
      );

      rgv_lks_secded_fix #(
          .DATA_W(LKS_SADDR_DATA_W)
      ) u_addr_check (
          .word_i  (addr_q),
          .word_o  (addr_fixed),
          .single_o(stb_addr_single[entry]),
          .double_o(stb_addr_double[entry])
      );

      assign stb_state[entry] = stb_control[entry*LKS_STB_STATE_W+:LKS_STB_STATE_W];
      assign stb_busy[entry] = stb_state[entry] != LKS_STB_FREE;
      assign stb_data[entry] = data_q;
      assign stb_addr[entry] = addr_q;
      // The lookup compares raw address bits, so any check failure counts.
      assign stb_addr_bad[entry] = stb_addr_single[entry] || stb_addr_double[entry];
    end
  endgenerate

  // LOOKUP
  // Only entries allocated before the read take part. An entry whose address
  // word fails its check hits every read as a partial overlap.
  reg [LKS_STB_DEPTH-1:0] lu_overlap;
  reg [LKS_STB_DEPTH-1:0] lu_bad;
  integer hit_index;
  always @* begin
    for (hit_index = 0; hit_index < LKS_STB_DEPTH; hit_index = hit_index + 1) begin
      lu_overlap[hit_index] = axi_lu_older_i[hit_index] && stb_busy[hit_index] &&
          stb_addr[hit_index][LKS_WADDR_W-1:0] == axi_lu_waddr_i &&
          (stb_addr[hit_index][LKS_SADDR_DATA_W-1:LKS_WADDR_W] & axi_lu_be_i) != {LKS_BE_W{1'b0}};
      lu_bad[hit_index] = axi_lu_older_i[hit_index] && stb_busy[hit_index] && stb_addr_bad[hit_index];
    end
  end

  // YOUNGEST OVERLAP
  // Each entry's distance back from the tail orders the entries by age, so
  // the youngest overlap comes out as a one-hot mask without a serial scan,
  // and its cover test and data word are selected from that mask.
  reg [LKS_STB_IDX_W-1:0] lu_distance[0:LKS_STB_DEPTH-1];
  integer distance_at;
  always @* begin
    for (distance_at = 0; distance_at < LKS_STB_DEPTH; distance_at = distance_at + 1) begin
      lu_distance[distance_at] = stb_tail - ONE - distance_at[LKS_STB_IDX_W-1:0];
    end
  end

  reg [LKS_STB_DEPTH-1:0] lu_youngest;
  reg lu_cover;
  reg [LKS_WORD_W-1:0] lu_word;
  integer candidate;
  integer rival;
  always @* begin
    lu_cover = 1'b0;
    lu_word  = {LKS_WORD_W{1'b0}};
    for (candidate = 0; candidate < LKS_STB_DEPTH; candidate = candidate + 1) begin
      lu_youngest[candidate] = lu_overlap[candidate];
      for (rival = 0; rival < LKS_STB_DEPTH; rival = rival + 1) begin
        if (rival != candidate && lu_overlap[rival] && lu_distance[rival] < lu_distance[candidate]) begin
          lu_youngest[candidate] = 1'b0;
        end
      end
      if (lu_youngest[candidate] &&
          (stb_addr[candidate][LKS_SADDR_DATA_W-1:LKS_WADDR_W] & axi_lu_be_i) == axi_lu_be_i) begin
        lu_cover = 1'b1;
      end
      if (lu_youngest[candidate]) lu_word = lu_word | stb_data[candidate];
    end
  end

  wire [LKS_STB_DEPTH-1:0] lu_hits = lu_overlap | lu_bad;

  reg [LKS_LOOKUP_W-1:0] lu_kind;
  always @* begin
    if (lu_hits == {LKS_STB_DEPTH{1'b0}}) begin
      lu_kind = LKS_LOOKUP_MISS;
    end else if (lu_bad == {LKS_STB_DEPTH{1'b0}} && lu_cover) begin
      lu_kind = LKS_LOOKUP_FORWARD;
    end else begin
      lu_kind = LKS_LOOKUP_PARTIAL;
    end
  end

  // The result's control fields are voted, while the data word keeps its check bits.
  localparam integer LOOKUP_W = 1 + LKS_LOOKUP_W + LKS_STB_DEPTH + LKS_BE_W;

  wire [LOOKUP_W-1:0] lu_result;
  wire [LOOKUP_W-1:0] lu_result_d = axi_lu_valid_i ? {1'b1, lu_kind, lu_hits, axi_lu_be_i} :
      {1'b0, LKS_LOOKUP_MISS, {LKS_STB_DEPTH{1'b0}}, axi_lu_be_i};
  // Read by the checker, which reports copies that disagree outside upset tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lu_result_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  rgv_lks_tmr #(
      .W(LOOKUP_W)
  ) u_lookup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(lu_result_d),
      .q_o(lu_result),
      .differ_o(lu_result_differ)
  );

  wire lu_res_valid = lu_result[LOOKUP_W-1];
  wire [LKS_LOOKUP_W-1:0] lu_res_kind = lu_result[LKS_STB_DEPTH+LKS_BE_W+:LKS_LOOKUP_W];
  wire [LKS_STB_DEPTH-1:0] lu_res_hits = lu_result[LKS_BE_W+:LKS_STB_DEPTH];
  wire [LKS_BE_W-1:0] lu_res_be = lu_result[LKS_BE_W-1:0];
  reg [LKS_WORD_W-1:0] lu_word_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lu_word_q <= {LKS_WORD_W{1'b0}};
    end else begin
      lu_word_q <= lu_word;
    end
  end

  // forwarded bytes in the read's lanes, corrected after the register
  wire [LKS_XLEN-1:0] lu_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire lu_data_single;  // corrected without a count
  /* verilator lint_on UNUSEDSIGNAL */
  wire lu_data_double;
  wire lu_forward = lu_res_valid && lu_res_kind == LKS_LOOKUP_FORWARD;
  reg [LKS_XLEN-1:0] lu_lanes;
  integer lane;

  rgv_lks_secded_dec #(
      .DATA_W(LKS_XLEN)
  ) u_lu_data_dec (
      .word_i  (lu_word_q),
      .data_o  (lu_data),
      .single_o(lu_data_single),
      .double_o(lu_data_double)
  );

  always @* begin
    for (lane = 0; lane < LKS_BE_W; lane = lane + 1) begin
      lu_lanes[lane*8+:8] = {8{lu_res_be[lane]}};
    end
  end

  // An uncorrectable word is never forwarded: the read holds as on a partial overlap.
  wire lu_data_bad = lu_forward && lu_data_double;

  assign lu_valid_o = lu_res_valid;
  assign lu_kind_o = lu_data_bad ? LKS_LOOKUP_PARTIAL : lu_res_kind;
  assign lu_hits_o = lu_res_hits;
  assign lu_data_o = lu_data & lu_lanes;

  // ERRORS
  assign ue_o = scrub_double || (send_committed && send_double) || lu_data_bad;
  assign corrected_o = scrub_fix_data || scrub_fix_addr || send_fix;

  // WRITE RESPONSE
  assign b_addr_o = {stb_addr[stb_head][LKS_WADDR_W-1:0], 2'b00};

endmodule
