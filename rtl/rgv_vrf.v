// Vector register file: four lane slices, port arbiter, read stage, write ports, replay, scrub and the post-reset clear.
`include "rgv_widths.vh"

module rgv_vrf #(
    parameter integer NUNIT     = 5,
    parameter integer NRD       = 3,
    parameter integer NWR       = 2,
    parameter integer NEG       = 128,
    parameter integer EGA_W     = 7,
    parameter integer EG_W      = 128,
    parameter integer ROB_W     = 3,
    parameter integer LANES     = 4,
    parameter integer WORD_W    = 39,
    parameter integer LOG_W     = `RGV_UL_W,
    parameter integer NREG      = NEG / `RGV_EGS,
    parameter integer COUNT_W   = 2,
    parameter integer ROB_DEPTH = 1 << ROB_W
) (
    input wire clk_i,
    input wire rst_ni,
    // micro-op requests and grants
    input wire [NUNIT-1:0] req_valid_i,
    input wire [NUNIT*NRD-1:0] req_rd_en_i,
    input wire [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i,
    input wire [NUNIT*NRD-1:0] req_rd_chk_i,
    input wire [NUNIT-1:0] req_wr_en_i,
    input wire [NUNIT*EGA_W-1:0] req_wr_addr_i,
    input wire [NUNIT*ROB_W-1:0] req_rob_i,
    input wire [NUNIT-1:0] req_first_i,
    input wire [NUNIT-1:0] req_wr_ok_i,
    input wire [NUNIT*NUNIT-1:0] req_prod_i,
    input wire [NUNIT-1:0] ds_valid_i,
    input wire [NUNIT-1:0] ds_prod_i,
    output wire [NUNIT-1:0] gnt_o,
    input wire [ROB_W-1:0] rob_head_i,
    input wire [NEG*COUNT_W-1:0] sb_pend_i,  // stored pending-write counts
    input wire [NEG-1:0] sb_inc_i,  // EGs this cycle's dispatch adds a pending write to
    input wire [ROB_DEPTH*NREG*COUNT_W-1:0] iss_own_i,  // generation table, entry-major
    // operands and write-back
    output wire [NUNIT*NRD*EG_W-1:0] opd_o,
    input wire [NUNIT*EG_W-1:0] wb_data_i,
    input wire [NUNIT*EG_W-1:0] wb_bmask_i,
    output wire [NWR-1:0] wp_valid_o,
    output wire [NWR*EGA_W-1:0] wp_addr_o,
    output wire [NWR*ROB_W-1:0] wp_rob_o,
    output wire clear_busy_o,
    // replay and traps
    output reg [NUNIT-1:0] rp_kill_o,
    output reg rp_squash_o,
    output wire [NUNIT-1:0] rp_wbkill_o,
    output reg err_valid_o,
    output reg [`RGV_XLEN-1:0] err_tval_o,
    output wire vrf_idle_o,
    input wire trap_hold_i,
    input wire flush_i,
    input wire sb_fault_i,
    input wire iss_fault_i,  // generation-table parity failure, registered
    // undo log
    output wire [NWR-1:0] wr_valid_o,
    output wire [NWR*EGA_W-1:0] wr_addr_o,
    output wire [NWR*ROB_W-1:0] wr_rob_o,
    output wire [NWR*LANES*WORD_W-1:0] wr_old_o,
    input wire [LOG_W-1:0] ul_used_i,
    input wire [NWR-1:0] ul_restore_i,
    input wire [NWR*EGA_W-1:0] ul_restore_addr_i,
    input wire [NWR*LANES*WORD_W-1:0] ul_restore_old_i
);

  `include "rgv_defines.vh"

  /* verilator lint_off UNUSEDPARAM */
  localparam integer LOG_DEPTH = RGV_UL_DEPTH;  // undo-log entries, read by the bound checker
  /* verilator lint_on UNUSEDPARAM */
  localparam integer LANE_W = RGV_LANE_W;
  localparam integer CHECK_W = RGV_ECC_W;
  localparam integer OLD_W = LANES * WORD_W;  // raw words of one EG
  localparam integer UNIT_W = RGV_UNIT_W;
  localparam integer DEPTH = RGV_LAT_MAX;
  localparam integer NSRC = NRD + 2 * NWR;  // array ports, chain registers, early write words
  localparam integer NSLOT = NUNIT * NRD;
  localparam integer LANE_IDX_W = $clog2(LANES);
  localparam integer TVAL_W = RGV_XLEN;
  localparam integer TVAL_EG_LSB = 5;  // tval: EG address in bits 11:5, lane in bits 1:0
  localparam integer CLEAR_CYCLES = RGV_CLEAR_CYCLES;
  localparam integer CLEAR_W = $clog2(CLEAR_CYCLES);
  localparam integer CLEAR_LAST_COUNT = CLEAR_CYCLES - 1;
  localparam [CLEAR_W-1:0] CLEAR_LAST = CLEAR_LAST_COUNT[CLEAR_W-1:0];

  // ARBITER
  wire [NRD-1:0] rd_valid_rd;
  wire [NRD*NEG-1:0] rd_sel_rd;
  wire [NRD*EGA_W-1:0] rd_addr_rd;
  wire [NSLOT-1:0] rd_chk_rd;
  wire [NSLOT*COUNT_W-1:0] rd_own_rd;
  wire [NSLOT-1:0] rd_early_rd;
  wire [NSLOT*NSRC-1:0] opd_src_rd;
  wire [NWR-1:0] due_valid;
  wire [NWR*UNIT_W-1:0] due_unit;
  wire [NWR*EGA_W-1:0] due_addr;
  wire [NWR*ROB_W-1:0] due_rob;
  wire [NWR-1:0] next_valid;
  wire [NWR*EGA_W-1:0] next_addr;
  wire res_busy;
  reg [NUNIT-1:0] wbkill_q;
  // A due write whose old word is uncorrectable may be suppressed, so the arbiter
  // takes it as not made. The port's own check also needs the write mask, which
  // arrives too late for the grant.
  wire [NWR-1:0] due_bad;
  wire gnt_hold;
  reg clear_busy_q;

  rgv_vrf_arb #(
      .NUNIT (NUNIT),
      .NRD   (NRD),
      .NWR   (NWR),
      .NEG   (NEG),
      .EGA_W (EGA_W),
      .EGS   (RGV_EGS),
      .ROB_W (ROB_W),
      .UNIT_W(UNIT_W),
      .DEPTH (DEPTH)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_rd_en_i  (req_rd_en_i),
      .req_rd_addr_i(req_rd_addr_i),
      .req_rd_chk_i (req_rd_chk_i),
      .req_wr_en_i  (req_wr_en_i),
      .req_wr_addr_i(req_wr_addr_i),
      .req_rob_i    (req_rob_i),
      .req_first_i  (req_first_i),
      .req_wr_ok_i  (req_wr_ok_i),
      .req_prod_i   (req_prod_i),
      .ds_valid_i   (ds_valid_i),
      .ds_prod_i    (ds_prod_i),
      .gnt_o        (gnt_o),
      .gnt_hold_i   (gnt_hold),
      .clear_busy_i (clear_busy_q),
      .rob_head_i   (rob_head_i),
      .sb_pend_i    (sb_pend_i),
      .iss_own_i    (iss_own_i),
      .ul_used_i    (ul_used_i),
      .kill_i       (rp_kill_o),
      .drain_i      (wbkill_q),
      .squash_i     (rp_squash_o),
      .flush_i      (flush_i),
      .busy_o       (res_busy),
      .rd_valid_o   (rd_valid_rd),
      .rd_sel_o     (rd_sel_rd),
      .rd_addr_o    (rd_addr_rd),
      .rd_chk_o     (rd_chk_rd),
      .rd_own_o     (rd_own_rd),
      .rd_early_o   (rd_early_rd),
      .opd_src_o    (opd_src_rd),
      .due_valid_o  (due_valid),
      .due_unit_o   (due_unit),
      .due_addr_o   (due_addr),
      .due_rob_o    (due_rob),
      .due_bad_i    (due_bad),
      .next_valid_o (next_valid),
      .next_addr_o  (next_addr)
  );

  // POST-RESET CLEAR
  // Port p writes EG 2c+p in clear cycle c. Grants are held off until the
  // sweep ends, so no reservation can meet it.
  reg [CLEAR_W-1:0] clear_count_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q  <= 1'b1;
      clear_count_q <= {CLEAR_W{1'b0}};
    end else if (clear_busy_q) begin
      clear_count_q <= clear_count_q + 1'b1;
      if (clear_count_q == CLEAR_LAST) clear_busy_q <= 1'b0;
    end
  end

  assign clear_busy_o = clear_busy_q;

  // SCRUB SCHEDULE
  // The corrected EG goes to the lowest port with no write due. An
  // instruction write to the EG before that rewrites it from the corrected
  // old word, so the scrub is dropped: it would now write a stale value.
  reg scrub_pending_q;
  reg scrub_start_q;
  reg [EGA_W-1:0] scrub_addr_q;
  reg [EG_W-1:0] scrub_data_q;
  reg [NWR-1:0] scrub_port;
  reg scrub_drop;
  reg scrub_taken;
  integer scrub_index;

  wire scrub_active = scrub_pending_q || scrub_start_q;

  always @* begin
    scrub_port  = {NWR{1'b0}};
    scrub_drop  = 1'b0;
    scrub_taken = 1'b0;
    for (scrub_index = 0; scrub_index < NWR; scrub_index = scrub_index + 1) begin
      if (due_valid[scrub_index] && due_addr[scrub_index*EGA_W+:EGA_W] == scrub_addr_q)
        scrub_drop = 1'b1;
    end
    for (scrub_index = 0; scrub_index < NWR; scrub_index = scrub_index + 1) begin
      if (scrub_active && !scrub_drop && !scrub_taken && !due_valid[scrub_index]) begin
        scrub_port[scrub_index] = 1'b1;
        scrub_taken = 1'b1;
      end
    end
  end

  wire scrub_done = scrub_drop || scrub_taken;

  // GRANT HOLD
  // No grant in the cycle of a kill, nor until the scrub write is made.
  assign gnt_hold = trap_hold_i || flush_i || rp_squash_o || (scrub_active && !scrub_done);

  // WRITE-PORT SELECTS
  // Entry 1 of a port's reservations is written next cycle: its address
  // selects the old-word read now and becomes the registered write select.
  // The read select leaves out the entry's valid bit, which a flush clears
  // late in the cycle. Only the capture enable of the old word sees the flush.
  wire [NWR*NEG-1:0] old_sel_wb;
  wire [NWR*NEG-1:0] old_read_sel;
  reg [NWR*NEG-1:0] wr_sel_q;
  wire [NWR*NEG-1:0] lane_sel_wb;
  wire [NWR-1:0] wp_valid_wb;
  wire [NWR*EGA_W-1:0] wp_addr_wb;
  wire [NWR-1:0] wp_made_wb;  // a write of merged data lands in this cycle
  wire [NWR*EGA_W-1:0] wp_made_addr;
  wire [NWR*EG_W-1:0] wp_merged;
  wire [NWR*LANES*WORD_W-1:0] wp_word;
  wire [NWR*LANES*WORD_W-1:0] wp_store;
  wire [NWR*EG_W-1:0] wp_chain;
  wire [NWR*LANES-1:0] wp_fail_lanes;
  wire [NWR*LANES-1:0] wp_fail_raw;
  wire [NWR-1:0] wp_fail;
  wire [NWR-1:0] wp_drop;  // the writer's earlier write-back was suppressed
  wire [LANES*NWR*WORD_W-1:0] lane_old_word;

  genvar port;
  genvar address;
  genvar lane;
  genvar other;
  generate
    for (port = 0; port < NWR; port = port + 1) begin : g_port
      localparam [NEG-1:0] CLEAR_FIRST = {{(NEG - 1) {1'b0}}, 1'b1} << port;
      wire [EGA_W-1:0] old_addr = next_addr[port*EGA_W+:EGA_W];
      wire [EGA_W-1:0] restore_addr = ul_restore_addr_i[port*EGA_W+:EGA_W];
      wire [NWR-1:0] bypass_hit;
      wire [LANES*WORD_W-1:0] old_word;

      for (address = 0; address < NEG; address = address + 1) begin : g_sel
        localparam [EGA_W-1:0] ADDRESS = address;
        assign old_read_sel[port*NEG+address] = old_addr == ADDRESS;
        assign old_sel_wb[port*NEG+address] = next_valid[port] && old_read_sel[port*NEG+address];

        // suppressed instruction write, scrub and undo-log restore
        assign lane_sel_wb[port*NEG+address] = (wr_sel_q[port*NEG+address] && !wp_fail[port] && !wp_drop[port])
            || (scrub_port[port] && scrub_addr_q == ADDRESS)
            || (ul_restore_i[port] && restore_addr == ADDRESS);
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) wr_sel_q[port*NEG+:NEG] <= CLEAR_FIRST;
        else if (clear_busy_q) wr_sel_q[port*NEG+:NEG] <= wr_sel_q[port*NEG+:NEG] << NWR;
        else wr_sel_q[port*NEG+:NEG] <= old_sel_wb[port*NEG+:NEG];
      end

      assign wp_drop[port] = due_valid[port] && wbkill_q[due_unit[port*UNIT_W+:UNIT_W]];
      assign wp_fail_lanes[port*LANES+:LANES] = wp_fail_raw[port*LANES+:LANES]
          & {LANES{!wp_drop[port]}};
      assign wp_fail[port] = |wp_fail_lanes[port*LANES+:LANES];
      assign wp_made_wb[port] = (due_valid[port] && !wp_fail[port] && !wp_drop[port])
          || scrub_port[port];
      assign wp_made_addr[port*EGA_W+:EGA_W] = scrub_port[port] ? scrub_addr_q
                                                                 : due_addr[port*EGA_W+:EGA_W];

      for (other = 0; other < NWR; other = other + 1) begin : g_bypass
        assign bypass_hit[other] = wp_made_wb[other]
            && wp_made_addr[other*EGA_W+:EGA_W] == old_addr;
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_old_lane
        assign old_word[lane*WORD_W+:WORD_W] = lane_old_word[(lane*NWR+port)*WORD_W+:WORD_W];
      end

      rgv_vrf_wport #(
          .NUNIT  (NUNIT),
          .NWR    (NWR),
          .LANES  (LANES),
          .LANE_W (LANE_W),
          .CHECK_W(CHECK_W),
          .UNIT_W (UNIT_W)
      ) u_wport (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .old_en_i     (next_valid[port]),
          .old_word_i   (old_word),
          .bypass_hit_i (bypass_hit),
          .bypass_data_i(wp_merged),
          .bypass_word_i(wp_word),
          .wr_valid_i   (due_valid[port]),
          .wr_unit_i    (due_unit[port*UNIT_W+:UNIT_W]),
          .wb_data_i    (wb_data_i),
          .wb_bmask_i   (wb_bmask_i),
          .clear_i      (clear_busy_q),
          .scrub_i      (scrub_port[port]),
          .scrub_data_i (scrub_data_q),
          .merged_o     (wp_merged[port*EG_W+:EG_W]),
          .word_o       (wp_word[port*LANES*WORD_W+:LANES*WORD_W]),
          .chain_o      (wp_chain[port*EG_W+:EG_W]),
          .old_raw_o    (wr_old_o[port*OLD_W+:OLD_W]),
          .fail_o       (wp_fail_raw[port*LANES+:LANES]),
          .old_bad_o    (due_bad[port])
      );

      // the undo log writes its raw words back unchanged
      assign wp_store[port*LANES*WORD_W+:LANES*WORD_W] = ul_restore_i[port]
          ? ul_restore_old_i[port*OLD_W+:OLD_W] : wp_word[port*LANES*WORD_W+:LANES*WORD_W];
    end
  endgenerate

  // Every reserved write is reported, also one suppressed for an
  // uncorrectable old word. Its old words are still what the array holds, and
  // keeping the mask out of these paths keeps the undo log's occupancy and the
  // scoreboard off the merge.
  assign wp_valid_wb = due_valid;
  assign wp_addr_wb = due_addr;
  assign wp_valid_o = wp_valid_wb;
  assign wp_rob_o = due_rob;
  assign wp_addr_o = wp_addr_wb;

  assign wr_valid_o = due_valid;
  assign wr_addr_o = due_addr;
  assign wr_rob_o = due_rob;

  // SUPPRESSED WRITE-BACKS
  // The unit freezes its stop point at the first suppressed write-back. Its
  // later writes, reserved before the kill and already past EX, would land
  // beyond that point, and an accumulating instruction would apply them twice
  // on the restart. In the next cycle its due write is therefore dropped as
  // well and its other reservations are cancelled.
  reg [NUNIT-1:0] wbkill;
  integer wbkill_port;
  integer wbkill_unit;

  always @* begin
    wbkill = {NUNIT{1'b0}};
    for (wbkill_port = 0; wbkill_port < NWR; wbkill_port = wbkill_port + 1) begin
      for (wbkill_unit = 0; wbkill_unit < NUNIT; wbkill_unit = wbkill_unit + 1) begin
        if ((wp_fail[wbkill_port] || wp_drop[wbkill_port])
            && due_unit[wbkill_port*UNIT_W+:UNIT_W] == wbkill_unit[UNIT_W-1:0])
          wbkill[wbkill_unit] = 1'b1;
      end
    end
  end

  assign rp_wbkill_o = wbkill;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wbkill_q <= {NUNIT{1'b0}};
    else wbkill_q <= wbkill & {NUNIT{!flush_i}};
  end

  // LANE SLICES
  wire [LANES*NRD*WORD_W-1:0] lane_rd_word;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [NWR*WORD_W-1:0] wr_word;

      for (port = 0; port < NWR; port = port + 1) begin : g_wr_word
        assign wr_word[port*WORD_W+:WORD_W] = wp_store[(port*LANES+lane)*WORD_W+:WORD_W];
      end

      rgv_vrf_lane #(
          .NRD   (NRD),
          .NWR   (NWR),
          .NEG   (NEG),
          .WORD_W(WORD_W)
      ) u_lane (
          .clk_i     (clk_i),
          .rd_sel_i  (rd_sel_rd),
          .rd_word_o (lane_rd_word[lane*NRD*WORD_W+:NRD*WORD_W]),
          .old_sel_i (old_read_sel),
          .old_word_o(lane_old_word[lane*NWR*WORD_W+:NWR*WORD_W]),
          .wr_sel_i  (lane_sel_wb),
          .wr_word_i (wr_word)
      );
    end
  endgenerate

  // READ STAGE
  // The raw word goes to the operands. The syndrome and corrected word are
  // computed beside it and registered for the replay and the scrub write.
  wire [NRD*EG_W-1:0] rd_data_rd;
  wire [NRD*LANES-1:0] rd_single_rd;
  wire [NRD*LANES-1:0] rd_double_rd;
  wire [NRD*EG_W-1:0] rd_fixed_rd;

  // only the flags are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NRD*LANES*CHECK_W-1:0] rd_syndrome_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar rd_port;
  generate
    for (rd_port = 0; rd_port < NRD; rd_port = rd_port + 1) begin : g_read
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_read_lane
        wire [WORD_W-1:0] word = lane_rd_word[(lane*NRD+rd_port)*WORD_W+:WORD_W];

        assign rd_data_rd[rd_port*EG_W+lane*LANE_W+:LANE_W] = word[LANE_W-1:0];

        rgv_secded_dec #(
            .DATA_W (LANE_W),
            .CHECK_W(CHECK_W)
        ) u_dec (
            .word_i    (word),
            .syndrome_o(rd_syndrome_rd[(rd_port*LANES+lane)*CHECK_W+:CHECK_W]),
            .single_o  (rd_single_rd[rd_port*LANES+lane]),
            .double_o  (rd_double_rd[rd_port*LANES+lane]),
            .data_o    (rd_fixed_rd[rd_port*EG_W+lane*LANE_W+:LANE_W])
        );
      end
    end
  endgenerate

  // OPERAND REGISTERS
  reg [NSLOT*EG_W-1:0] opd_q;

  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_opd
      wire [NSRC-1:0] source = opd_src_rd[slot*NSRC+:NSRC];
      reg [EG_W-1:0] operand;
      integer src;

      always @* begin
        operand = {EG_W{1'b0}};
        for (src = 0; src < NRD; src = src + 1) begin
          operand = operand | ({EG_W{source[src]}} & rd_data_rd[src*EG_W+:EG_W]);
        end
        for (src = 0; src < NWR; src = src + 1) begin
          operand = operand | ({EG_W{source[NRD+src]}} & wp_chain[src*EG_W+:EG_W])
              | ({EG_W{source[NRD+NWR+src]}} & wp_merged[src*EG_W+:EG_W]);
        end
      end

      always @(posedge clk_i) begin
        if (|source) opd_q[slot*EG_W+:EG_W] <= operand;
      end
    end
  endgenerate

  assign opd_o = opd_q;

  // OWNER OF EACH READ PORT
  // Taken from the registered operand sources, so the grant path carries no
  // extra load for it.
  reg [NRD*NUNIT-1:0] rd_owner_rd;  // bit p*NUNIT+u: unit u reads through port p
  integer owner_port;
  integer owner_unit;
  integer owner_slot;

  always @* begin
    rd_owner_rd = {NRD * NUNIT{1'b0}};
    for (owner_port = 0; owner_port < NRD; owner_port = owner_port + 1) begin
      for (owner_unit = 0; owner_unit < NUNIT; owner_unit = owner_unit + 1) begin
        for (owner_slot = 0; owner_slot < NRD; owner_slot = owner_slot + 1) begin
          if (opd_src_rd[(owner_unit*NRD+owner_slot)*NSRC+owner_port])
            rd_owner_rd[owner_port*NUNIT+owner_unit] = 1'b1;
        end
      end
    end
  end

  // GUARD VOTE
  // The voted count of the RD cycle may exceed the count a read was granted
  // on only by the write of the grant cycle's dispatch, and for an early
  // chain by the write of this cycle, which is not yet subtracted.
  reg [NEG-1:0] inc_rd_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inc_rd_q <= {NEG{1'b0}};
    else inc_rd_q <= sb_inc_i;
  end

  reg [NRD*COUNT_W-1:0] port_pend;
  reg [NRD-1:0] port_inc;
  reg [NWR*COUNT_W-1:0] early_pend;
  reg [NWR-1:0] early_inc;
  integer vote_port;
  integer vote_address;

  always @* begin
    port_pend = {NRD * COUNT_W{1'b0}};
    port_inc  = {NRD{1'b0}};
    for (vote_port = 0; vote_port < NRD; vote_port = vote_port + 1) begin
      for (vote_address = 0; vote_address < NEG; vote_address = vote_address + 1) begin
        if (rd_sel_rd[vote_port*NEG+vote_address]) begin
          port_pend[vote_port*COUNT_W+:COUNT_W] = port_pend[vote_port*COUNT_W+:COUNT_W]
              | sb_pend_i[vote_address*COUNT_W+:COUNT_W];
          port_inc[vote_port] = port_inc[vote_port] | inc_rd_q[vote_address];
        end
      end
    end
    for (vote_port = 0; vote_port < NWR; vote_port = vote_port + 1) begin
      early_pend[vote_port*COUNT_W+:COUNT_W] =
          sb_pend_i[due_addr[vote_port*EGA_W+:EGA_W]*COUNT_W+:COUNT_W];
      early_inc[vote_port] = inc_rd_q[due_addr[vote_port*EGA_W+:EGA_W]];
    end
  end

  // Reads squashed in this cycle are not judged: their micro-ops read again
  // after the rewind.
  wire rd_judged = !rp_squash_o && !flush_i;
  reg [NRD-1:0] rd_single;
  reg [NRD-1:0] rd_double;
  reg [NSLOT-1:0] rd_vote_fail;
  reg [NUNIT-1:0] rd_guard;
  reg [COUNT_W-1:0] vote_pend;
  reg vote_inc;
  reg [COUNT_W+1:0] vote_limit;
  integer check_port;
  integer check_slot;

  always @* begin
    for (check_port = 0; check_port < NRD; check_port = check_port + 1) begin
      rd_single[check_port] = rd_judged && rd_valid_rd[check_port]
          && (|rd_single_rd[check_port*LANES+:LANES]);
      rd_double[check_port] = rd_judged && rd_valid_rd[check_port]
          && (|rd_double_rd[check_port*LANES+:LANES]);
    end
    rd_guard = {NUNIT{1'b0}};
    for (check_slot = 0; check_slot < NSLOT; check_slot = check_slot + 1) begin
      vote_pend = {COUNT_W{1'b0}};
      vote_inc  = 1'b0;
      for (check_port = 0; check_port < NRD; check_port = check_port + 1) begin
        if (opd_src_rd[check_slot*NSRC+check_port]) begin
          vote_pend = vote_pend | port_pend[check_port*COUNT_W+:COUNT_W];
          vote_inc  = vote_inc | port_inc[check_port];
        end
      end
      for (check_port = 0; check_port < NWR; check_port = check_port + 1) begin
        if (opd_src_rd[check_slot*NSRC+NRD+NWR+check_port]) begin
          vote_pend = vote_pend | early_pend[check_port*COUNT_W+:COUNT_W];
          vote_inc  = vote_inc | early_inc[check_port];
        end
      end
      vote_limit = {2'b00, rd_own_rd[check_slot*COUNT_W+:COUNT_W]}
          + {{(COUNT_W + 1) {1'b0}}, vote_inc} + {{(COUNT_W + 1) {1'b0}}, rd_early_rd[check_slot]};
      rd_vote_fail[check_slot] = rd_chk_rd[check_slot] && {2'b00, vote_pend} > vote_limit;
      if (rd_judged && rd_vote_fail[check_slot]) rd_guard[check_slot/NRD] = 1'b1;
    end
  end

  // Any failed vote in RD, judged or not. Only the block checker reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_guard_rd = |rd_vote_fail;
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  // An uncorrectable word or a scoreboard fault kills every unit and outranks
  // any single error found with it. The tval names the lowest failing read
  // port and lane, then the lowest failing write port and lane.
  reg [NUNIT-1:0] replay_units;
  reg fatal;
  reg uncorrectable;
  reg [EGA_W-1:0] tval_addr;
  reg [LANE_IDX_W-1:0] tval_lane;
  reg tval_found;
  reg [EGA_W-1:0] fixed_addr;
  reg [EG_W-1:0] fixed_data;
  reg fixed_found;
  integer event_port;
  integer event_lane;

  always @* begin
    replay_units = {NUNIT{1'b0}};
    for (event_port = 0; event_port < NRD; event_port = event_port + 1) begin
      if (rd_single[event_port]) replay_units = replay_units | rd_owner_rd[event_port*NUNIT+:NUNIT];
    end
    replay_units = replay_units | rd_guard;
    uncorrectable = (|rd_double) || (|wp_fail);
    fatal = uncorrectable || sb_fault_i || iss_fault_i;

    tval_addr = {EGA_W{1'b0}};
    tval_lane = {LANE_IDX_W{1'b0}};
    tval_found = 1'b0;
    for (event_port = 0; event_port < NRD; event_port = event_port + 1) begin
      for (event_lane = 0; event_lane < LANES; event_lane = event_lane + 1) begin
        if (!tval_found && rd_double[event_port] && rd_double_rd[event_port*LANES+event_lane]) begin
          tval_found = 1'b1;
          tval_addr  = rd_addr_rd[event_port*EGA_W+:EGA_W];
          tval_lane  = event_lane[LANE_IDX_W-1:0];
        end
      end
    end
    for (event_port = 0; event_port < NWR; event_port = event_port + 1) begin
      for (event_lane = 0; event_lane < LANES; event_lane = event_lane + 1) begin
        if (!tval_found && wp_fail_lanes[event_port*LANES+event_lane]) begin
          tval_found = 1'b1;
          tval_addr  = due_addr[event_port*EGA_W+:EGA_W];
          tval_lane  = event_lane[LANE_IDX_W-1:0];
        end
      end
    end

    fixed_addr  = {EGA_W{1'b0}};
    fixed_data  = {EG_W{1'b0}};
    fixed_found = 1'b0;
    for (event_port = 0; event_port < NRD; event_port = event_port + 1) begin
      if (!fixed_found && rd_single[event_port]) begin
        fixed_found = 1'b1;
        fixed_addr  = rd_addr_rd[event_port*EGA_W+:EGA_W];
        fixed_data  = rd_fixed_rd[event_port*EG_W+:EG_W];
      end
    end
  end

  wire [TVAL_W-1:0] tval = {
    {(TVAL_W - TVAL_EG_LSB - EGA_W) {1'b0}},
    tval_addr,
    {(TVAL_EG_LSB - LANE_IDX_W) {1'b0}},
    tval_lane
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_kill_o   <= {NUNIT{1'b0}};
      rp_squash_o <= 1'b0;
      err_valid_o <= 1'b0;
      err_tval_o  <= {TVAL_W{1'b0}};
    end else begin
      rp_kill_o   <= fatal ? {NUNIT{1'b1}} : replay_units;
      rp_squash_o <= fatal || (|replay_units);
      err_valid_o <= uncorrectable;
      if (uncorrectable) err_tval_o <= tval;
    end
  end

  // SCRUB STATE
  // The corrected EG is held until its write. No read is judged while a scrub
  // is pending, since grants are held from the kill until the scrub cycle.
  wire scrub_start_d = fixed_found && !fatal && !scrub_active;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_start_q   <= 1'b0;
      scrub_pending_q <= 1'b0;
      scrub_addr_q    <= {EGA_W{1'b0}};
    end else begin
      scrub_start_q   <= scrub_start_d && !flush_i;
      scrub_pending_q <= scrub_active && !scrub_done && !flush_i;
      if (scrub_start_d) scrub_addr_q <= fixed_addr;
    end
  end

  always @(posedge clk_i) begin
    if (scrub_start_d) scrub_data_q <= fixed_data;
  end

  // IDLE
  // Micro-ops granted in the last two cycles are in RD or EX.
  reg [NUNIT-1:0] gnt_rd_q;
  reg [NUNIT-1:0] gnt_ex_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_rd_q <= {NUNIT{1'b0}};
      gnt_ex_q <= {NUNIT{1'b0}};
    end else begin
      gnt_rd_q <= gnt_o;
      gnt_ex_q <= gnt_rd_q;
    end
  end

  assign vrf_idle_o = !res_busy && !scrub_active && !(|gnt_rd_q) && !(|gnt_ex_q);

endmodule
