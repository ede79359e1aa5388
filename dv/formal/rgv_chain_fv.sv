// Formal harness: the read rule and the write order per EG, around the scoreboard and the arbiter, with replays and traps.
module rgv_chain_fv #(
    parameter int NREG  = 8,
    parameter int EGS   = 2,
    parameter int CHECK = 0   // 0: the read rule, 1: the write order, 2: the grant side of the read rule
) (
    input logic clk_i,
    input logic rst_ni,

    // dispatch of one instruction
    input logic                ds_valid_i,
    input logic [         2:0] ds_unit_i,
    input logic [    NREG-1:0] ds_dst_i,   // registers written
    input logic [    NREG-1:0] ds_src_i,   // registers read with a check
    input logic [NREG*EGS-1:0] ds_clr_i,   // EGs it will write
    input logic [NREG*EGS-1:0] ds_rds_i,   // EGs it must read

    // units
    input logic [    4:0] fin_i,  // the sequenced instruction has been granted its last micro-op
    input logic [    4:0] req_valid_i,
    input logic [    4:0] req_first_i,
    input logic [   14:0] req_rd_en_i,
    input logic [   59:0] req_rd_addr_i,
    input logic [   14:0] req_rd_chk_i,
    input logic [    4:0] req_wr_en_i,
    input logic [   19:0] req_wr_addr_i,
    input logic [    4:0] req_wr_ok_i,
    input logic [   24:0] req_prod_i,
    input logic [    4:0] cpl_valid_i,  // the unit completes its older instruction
    input logic           cpl_fault_i,  // a load-store completion carries a memory fault

    // replay, errors and trap
    input logic [4:0] replay_i,    // units whose micro-op in EX read a correctable word
    input logic       error_i,     // an uncorrectable operand word, or a control-state fault
    input logic [1:0] due_bad_i,   // the due write's old word is uncorrectable
    input logic [1:0] suppress_i,  // the port suppresses the bad write, whose mask is partial
    input logic       hold_i,      // scrub write pending
    input logic       flush_i,
    input logic       commit_i,
    input logic       clear_busy_i,
    input logic [5:0] ul_used_i
);

  localparam int NEG = NREG * EGS;
  localparam int EGA_W = 4;
  localparam int NUNIT = 5;
  localparam int NAL = 3;  // units 0 to 2 run the aligned class
  localparam int NRD = 3;
  localparam int NWR = 2;
  localparam int NROB = 8;
  localparam int DEPTH = 5;
  localparam int NSRC = NRD + 2 * NWR;

  // SCOREBOARD AND ARBITER
  logic [2*NEG-1:0] sb_pend;
  logic [NROB*NREG*2-1:0] iss_own;
  logic [NUNIT-1:0] ds_prod;
  logic [NUNIT-1:0] gnt;
  logic [NUNIT*NRD-1:0] rd_chk;
  logic [NUNIT*NRD*NSRC-1:0] opd_src;
  logic [NWR-1:0] due_valid;
  logic [NWR*3-1:0] due_unit;
  logic [NWR*EGA_W-1:0] due_addr;
  logic [NWR*3-1:0] due_rob;
  logic [NUNIT*3-1:0] req_rob;
  logic [NUNIT-1:0] ds_here;
  logic [NUNIT-1:0] kill;
  logic squash;
  logic gnt_hold;
  logic [NUNIT-1:0] drain_q;
  logic [2:0] tail;
  logic [2:0] head_q;

  /* verilator lint_off PINCONNECTEMPTY */
  rgv_sb #(
      .NREG(NREG),
      .EGS (EGS)
  ) u_sb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .ds_valid_i(ds_valid_i),
      .ds_inc_i  (ds_clr_i),
      .wb_valid_i(due_valid),
      .wb_addr_i ({3'b000, due_addr[EGA_W+:EGA_W], 3'b000, due_addr[0+:EGA_W]}),
      .pend_o    (sb_pend),
      .fault_o   ()
  );

  rgv_vrf_arb #(
      .NUNIT (NUNIT),
      .NRD   (NRD),
      .NWR   (NWR),
      .NEG   (NEG),
      .EGA_W (EGA_W),
      .EGS   (EGS),
      .ROB_W (3),
      .UNIT_W(3),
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
      .req_rob_i    (req_rob),
      .req_first_i  (req_first_i),
      .req_wr_ok_i  (req_wr_ok_i),
      .req_prod_i   (req_prod_i),
      .ds_valid_i   (ds_here),
      .ds_prod_i    (ds_prod),
      .gnt_o        (gnt),
      .gnt_hold_i   (gnt_hold),
      .clear_busy_i (clear_busy_i),
      .rob_head_i   (head_q),
      .sb_pend_i    (sb_pend),
      .iss_own_i    (iss_own),
      .ul_used_i    (ul_used_i),
      .kill_i       (kill),
      .drain_i      (drain_q),
      .squash_i     (squash),
      .flush_i      (flush_i),
      .busy_o       (),
      .rd_valid_o   (),
      .rd_sel_o     (),
      .rd_addr_o    (),
      .rd_chk_o     (rd_chk),
      .rd_own_o     (),
      .rd_early_o   (),
      .opd_src_o    (opd_src),
      .due_valid_o  (due_valid),
      .due_unit_o   (due_unit),
      .due_addr_o   (due_addr),
      .due_rob_o    (due_rob),
      .due_bad_i    (due_bad_i),
      .next_valid_o (),
      .next_addr_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ERRORS AND TRAP
  // A suppressed write or an uncorrectable operand is detected in cycle t.
  // In t+1 every unit's micro-ops in RD and EX are killed, and grants stop
  // until the flush. The register file drops every later write of a unit
  // whose write was suppressed or dropped, and cancels its reservations.
  logic [NWR-1:0] wp_fail;
  logic [NWR-1:0] wp_drop;
  logic [NWR-1:0] wp_made;
  logic [NUNIT-1:0] wbkill;
  logic fatal_q;
  logic error_q;
  logic [NUNIT-1:0] replay_q;

  always_comb begin
    wbkill = '0;
    for (int p = 0; p < NWR; p++) begin
      wp_drop[p] = due_valid[p] && drain_q[due_unit[p*3+:3]];
      wp_fail[p] = due_valid[p] && suppress_i[p] && !wp_drop[p];
      wp_made[p] = due_valid[p] && !wp_fail[p] && !wp_drop[p];
      if (wp_fail[p] || wp_drop[p]) wbkill[due_unit[p*3+:3]] = 1'b1;
    end
    kill = fatal_q ? {NUNIT{1'b1}} : replay_q;
    squash = fatal_q || (|replay_q);
    gnt_hold = fatal_q || error_q || flush_i || squash || hold_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      error_q <= 1'b0;
      replay_q <= '0;
      drain_q <= '0;
    end else begin
      fatal_q <= error_i || (|wp_fail);
      error_q <= (error_q || fatal_q) && !flush_i;
      replay_q <= replay_i;
      drain_q <= wbkill & {NUNIT{!flush_i}};
    end
  end

  // GRANT HISTORY
  // A kill takes back the unit's micro-op granted two cycles ago, a squash
  // every micro-op granted in the last cycle.
  logic [NUNIT-1:0] gnt_q1;
  logic [NUNIT-1:0] gnt_q2;
  logic [NUNIT-1:0] gnt_wr_q1;
  logic [NUNIT-1:0] gnt_wr_q2;
  logic [NUNIT*NRD-1:0] gnt_rd_q1;
  logic [NUNIT*NRD-1:0] gnt_rd_q2;
  logic [NUNIT*NRD*EGA_W-1:0] gnt_rd_addr_q1;
  logic [NUNIT*NRD*EGA_W-1:0] gnt_rd_addr_q2;
  logic [NUNIT*EGA_W-1:0] gnt_addr_q1;
  logic [NUNIT*EGA_W-1:0] gnt_addr_q2;
  logic [NUNIT*3-1:0] gnt_rob_q1;
  logic [NUNIT*3-1:0] gnt_rob_q2;
  logic [NUNIT-1:0] lost_now;  // the unit's micro-op granted in the last cycle is taken back now
  logic [NUNIT-1:0] lost_old;  // the one granted two cycles ago

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      lost_now[u] = gnt_q1[u] && squash;
      lost_old[u] = gnt_q2[u] && kill[u];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q1 <= '0;
      gnt_q2 <= '0;
      gnt_wr_q1 <= '0;
      gnt_wr_q2 <= '0;
      gnt_rd_q1 <= '0;
      gnt_rd_q2 <= '0;
      gnt_rd_addr_q1 <= '0;
      gnt_rd_addr_q2 <= '0;
      gnt_addr_q1 <= '0;
      gnt_addr_q2 <= '0;
      gnt_rob_q1 <= '0;
      gnt_rob_q2 <= '0;
    end else begin
      gnt_q1 <= gnt;
      gnt_q2 <= gnt_q1 & ~lost_now & {NUNIT{!flush_i}};
      gnt_wr_q1 <= gnt & req_wr_en_i;
      gnt_wr_q2 <= gnt_wr_q1 & ~lost_now & {NUNIT{!flush_i}};
      for (int u = 0; u < NUNIT; u++) begin
        gnt_rd_q1[u*NRD+:NRD] <= req_rd_en_i[u*NRD+:NRD] & {NRD{gnt[u]}};
        gnt_rd_q2[u*NRD+:NRD] <= gnt_rd_q1[u*NRD+:NRD] & {NRD{!lost_now[u] && !flush_i}};
      end
      gnt_rd_addr_q1 <= req_rd_addr_i;
      gnt_rd_addr_q2 <= gnt_rd_addr_q1;
      gnt_addr_q1 <= req_wr_addr_i;
      gnt_addr_q2 <= gnt_addr_q1;
      gnt_rob_q1 <= req_rob;
      gnt_rob_q2 <= gnt_rob_q1;
    end
  end

  // REORDER BUFFER
  // Entries are allocated at the tail and commit in order once completed.
  // An entry that completed with a memory fault and left writes unmade is
  // not committed, because its trap flushes it.
  logic [3:0] count_q;
  logic [NROB-1:0] live_q;  // dispatched and not completed
  logic [NROB*NEG-1:0] owed_q;
  logic commit;

  assign tail = head_q + count_q[2:0];
  assign commit = commit_i && count_q != 4'd0 && !live_q[head_q]
      && owed_q[32'(head_q)*NEG+:NEG] == '0;

  function automatic logic [2:0] age(input logic [2:0] rob, input logic [2:0] head);
    return rob - head;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= tail;
      count_q <= '0;
    end else begin
      head_q  <= head_q + {2'b00, commit};
      count_q <= count_q + {3'b000, ds_valid_i} - {3'b000, commit};
    end
  end

  // IN-FLIGHT INSTRUCTIONS BY ROB INDEX
  // need: EGs still to be granted a write. owed: EGs not yet written by a
  // made write. reach: EGs reached by a reported write, suppressed and
  // dropped ones included. rneed: EGs still to be read. rread: EGs read by a
  // micro-op that stands (granted in an earlier cycle and not taken back).
  logic [NROB*3-1:0] unit_q;
  logic [NROB*NREG-1:0] dst_q;
  logic [NROB*NREG-1:0] src_q;
  logic [NROB*NEG-1:0] clr_q;
  logic [NROB*NEG-1:0] rds_q;
  logic [NROB*NEG-1:0] need_q;
  logic [NROB*NEG-1:0] reach_q;
  logic [NROB*NEG-1:0] rread_q;
  logic [NROB-1:0] fin_q;  // every micro-op granted
  logic fault_held_q;

  // UNIT CONTEXTS
  // A unit holds at most two instructions in program order, the older in
  // context a. It sequences the older one until it has been granted its last
  // micro-op, then the younger.
  logic [NUNIT*2-1:0] held_q;  // number held
  logic [NUNIT*3-1:0] rob_a_q;
  logic [NUNIT*3-1:0] rob_b_q;
  logic [NUNIT-1:0] seq_valid;
  logic [NUNIT*3-1:0] seq_rob;
  logic [NUNIT-1:0] can_take;
  logic [NUNIT*3-1:0] cpl_rob;

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      ds_here[u] = ds_valid_i && ds_unit_i == 3'(u);
      cpl_rob[u*3+:3] = rob_a_q[u*3+:3];
      seq_valid[u] = 1'b0;
      seq_rob[u*3+:3] = rob_a_q[u*3+:3];
      if (held_q[u*2+:2] != 2'd0 && !fin_q[rob_a_q[u*3+:3]]) seq_valid[u] = 1'b1;
      else if (held_q[u*2+:2] == 2'd2 && !fin_q[rob_b_q[u*3+:3]]) begin
        seq_valid[u] = 1'b1;
        seq_rob[u*3+:3] = rob_b_q[u*3+:3];
      end
      // the reduction and permute unit and the load-store unit take their
      // next instruction once the previous one has written back
      if (held_q[u*2+:2] == 2'd0) can_take[u] = 1'b1;
      else if (held_q[u*2+:2] == 2'd1 && fin_q[rob_a_q[u*3+:3]])
        can_take[u] = u < NAL || owed_q[32'(rob_a_q[u*3+:3])*NEG+:NEG] == '0;
      else can_take[u] = 1'b0;
      req_rob[u*3+:3] = req_first_i[u] ? tail : seq_rob[u*3+:3];
    end
  end

  // GENERATION TABLE
  // own[e][r]: in-flight writers of register r that are e itself or younger.
  logic [NROB*NREG*2-1:0] own_q;
  logic [NROB*NREG*2-1:0] own_d;

  always_comb begin
    own_d = own_q;
    if (ds_valid_i) begin
      for (int k = 0; k < NROB; k++) begin
        for (int r = 0; r < NREG; r++) begin
          if (3'(k) == tail) own_d[(k*NREG+r)*2+:2] = {1'b0, ds_dst_i[r]};
          else if (ds_dst_i[r] && own_q[(k*NREG+r)*2+:2] != 2'd3)
            own_d[(k*NREG+r)*2+:2] = own_q[(k*NREG+r)*2+:2] + 2'd1;
        end
      end
    end
  end

  assign iss_own = own_q;

  // NEXT STATE OF THE RECORDS
  // The dispatch goes first, so that a first micro-op granted in its
  // dispatch cycle takes its EGs off the new instruction's obligations.
  logic [NROB*NEG-1:0] need_d;
  logic [NROB*NEG-1:0] owed_d;
  logic [NROB*NEG-1:0] reach_d;
  logic [NROB*NEG-1:0] rread_d;
  logic [NROB-1:0] fin_d;
  logic [NROB-1:0] cpl_here;

  always_comb begin
    need_d  = need_q;
    owed_d  = owed_q;
    reach_d = reach_q;
    rread_d = rread_q;
    fin_d   = fin_q;
    if (ds_valid_i) begin
      need_d[32'(tail)*NEG+:NEG]  = ds_clr_i;
      owed_d[32'(tail)*NEG+:NEG]  = ds_clr_i;
      reach_d[32'(tail)*NEG+:NEG] = '0;
      rread_d[32'(tail)*NEG+:NEG] = '0;
      fin_d[tail] = 1'b0;
    end
    for (int u = 0; u < NUNIT; u++) begin
      if (fin_i[u] && seq_valid[u]) fin_d[seq_rob[u*3+:3]] = 1'b1;
    end
    for (int u = 0; u < NUNIT; u++) begin
      if (gnt[u] && req_wr_en_i[u])
        need_d[32'(req_rob[u*3+:3])*NEG+32'(req_wr_addr_i[u*4+:4])] = 1'b0;
      for (int s = 0; s < NRD; s++) begin
        if (gnt[u] && req_rd_en_i[u*NRD+s])
          rread_d[32'(req_rob[u*3+:3])*NEG+32'(req_rd_addr_i[(u*NRD+s)*4+:4])] = 1'b1;
      end
    end
    for (int u = 0; u < NUNIT; u++) begin
      if (lost_old[u]) begin
        fin_d[gnt_rob_q2[u*3+:3]] = 1'b0;
        if (gnt_wr_q2[u]) need_d[32'(gnt_rob_q2[u*3+:3])*NEG+32'(gnt_addr_q2[u*4+:4])] = 1'b1;
        for (int s = 0; s < NRD; s++) begin
          if (gnt_rd_q2[u*NRD+s])
            rread_d[32'(gnt_rob_q2[u*3+:3])*NEG+32'(gnt_rd_addr_q2[(u*NRD+s)*4+:4])] = 1'b0;
        end
      end
      if (lost_now[u]) begin
        fin_d[gnt_rob_q1[u*3+:3]] = 1'b0;
        if (gnt_wr_q1[u]) need_d[32'(gnt_rob_q1[u*3+:3])*NEG+32'(gnt_addr_q1[u*4+:4])] = 1'b1;
        for (int s = 0; s < NRD; s++) begin
          if (gnt_rd_q1[u*NRD+s])
            rread_d[32'(gnt_rob_q1[u*3+:3])*NEG+32'(gnt_rd_addr_q1[(u*NRD+s)*4+:4])] = 1'b0;
        end
      end
    end
    for (int p = 0; p < NWR; p++) begin
      if (due_valid[p]) reach_d[32'(due_rob[p*3+:3])*NEG+32'(due_addr[p*4+:4])] = 1'b1;
      if (wp_made[p]) owed_d[32'(due_rob[p*3+:3])*NEG+32'(due_addr[p*4+:4])] = 1'b0;
    end
    for (int k = 0; k < NROB; k++) begin
      cpl_here[k] = 1'b0;
      for (int u = 0; u < NUNIT; u++) begin
        if (cpl_valid_i[u] && cpl_rob[u*3+:3] == 3'(k)) cpl_here[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      unit_q <= '0;
      dst_q <= '0;
      src_q <= '0;
      clr_q <= '0;
      rds_q <= '0;
      own_q <= '0;
      need_q <= '0;
      owed_q <= '0;
      reach_q <= '0;
      rread_q <= '0;
      fin_q <= '0;
      held_q <= '0;
      rob_a_q <= '0;
      rob_b_q <= '0;
      fault_held_q <= 1'b0;
    end else if (flush_i) begin
      live_q <= '0;
      own_q <= '0;
      need_q <= '0;
      owed_q <= '0;
      reach_q <= '0;
      rread_q <= '0;
      fin_q <= '0;
      held_q <= '0;
      fault_held_q <= 1'b0;
    end else begin
      for (int u = 0; u < NUNIT; u++) begin
        if (cpl_valid_i[u]) begin
          rob_a_q[u*3+:3] <= rob_b_q[u*3+:3];
          held_q[u*2+:2] <= held_q[u*2+:2] - 2'd1;
        end
        if (ds_here[u]) begin
          if (held_q[u*2+:2] == 2'd0 || (held_q[u*2+:2] == 2'd1 && cpl_valid_i[u]))
            rob_a_q[u*3+:3] <= tail;
          else rob_b_q[u*3+:3] <= tail;
          held_q[u*2+:2] <= held_q[u*2+:2] + 2'd1 - {1'b0, cpl_valid_i[u]};
        end
      end
      for (int k = 0; k < NROB; k++) begin
        if (cpl_here[k]) live_q[k] <= 1'b0;
      end
      if (cpl_valid_i[4] && cpl_fault_i) fault_held_q <= 1'b1;
      if (ds_valid_i) begin
        live_q[tail] <= 1'b1;
        unit_q[32'(tail)*3+:3] <= ds_unit_i;
        dst_q[32'(tail)*NREG+:NREG] <= ds_dst_i;
        src_q[32'(tail)*NREG+:NREG] <= ds_src_i;
        clr_q[32'(tail)*NEG+:NEG] <= ds_clr_i;
        rds_q[32'(tail)*NEG+:NEG] <= ds_rds_i;
      end
      own_q <= own_d;
      need_q <= need_d;
      owed_q <= owed_d;
      reach_q <= reach_d;
      rread_q <= rread_d;
      fin_q <= fin_d;
    end
  end

  // ENVIRONMENT
  // Each assumption stands for a rule of the issue unit, the units or the
  // commit unit, which are not in the harness.
  logic started_q;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  logic [NEG-1:0] dst_egs;
  logic [NEG-1:0] src_egs;
  logic [NROB*NEG-1:0] in_flight;  // writes granted and not yet reported
  logic [NEG-1:0] unit_read_egs;
  int same_writers;
  logic [NROB-1:0] older_than_e;
  logic [2:0] req_e;

  always_comb begin
    // the run starts in reset
    assume (started_q || !rst_ni);
    in_flight = owed_q & ~need_q & ~reach_q;
    for (int x = 0; x < NEG; x++) begin
      dst_egs[x] = ds_dst_i[x/EGS];
      src_egs[x] = ds_src_i[x/EGS];
    end

    // Dispatch: one instruction per cycle, into a free ROB entry, to a unit
    // that can take it, and not under a flush, a trap hold or a held fault.
    ds_prod = '0;
    same_writers = 0;
    if (ds_valid_i) begin
      assume (ds_unit_i < 3'(NUNIT));
      assume (can_take[ds_unit_i]);
      assume (count_q != 4'(NROB));
      assume (!flush_i && !fatal_q && !error_q && !fault_held_q);
      assume ((ds_clr_i & ~dst_egs) == '0);
      assume ((ds_rds_i & ~src_egs) == '0);
      for (int k = 0; k < NROB; k++) begin
        if (live_q[k]) begin
          // WAR: a reader in another unit is per-EG only when both are aligned
          if ((src_q[k*NREG+:NREG] & ds_dst_i) != '0 && unit_q[k*3+:3] != ds_unit_i)
            assume (unit_q[k*3+:3] < 3'(NAL) && ds_unit_i < 3'(NAL));
          // WAW: the same group and EGs, the only writer in flight, and both
          // aligned or in one unit
          if ((dst_q[k*NREG+:NREG] & ds_dst_i) != '0) begin
            same_writers = same_writers + 1;
            assume (dst_q[k*NREG+:NREG] == ds_dst_i && clr_q[k*NEG+:NEG] == ds_clr_i);
            assume (unit_q[k*3+:3] == ds_unit_i
                    || (unit_q[k*3+:3] < 3'(NAL) && ds_unit_i < 3'(NAL)));
          end
          if ((dst_q[k*NREG+:NREG] & ds_src_i) != '0) ds_prod[unit_q[k*3+:3]] = 1'b1;
        end
      end
      assume (same_writers <= 1);
      ds_prod[ds_unit_i] = 1'b0;
    end

    for (int u = 0; u < NUNIT; u++) begin
      // A first request comes from a unit that can take an instruction, for
      // the instruction in the dispatch stage. Any other request is for the
      // sequenced instruction.
      if (req_valid_i[u] && req_first_i[u]) assume (can_take[u]);
      if (req_valid_i[u] && !req_first_i[u]) assume (seq_valid[u]);
      req_e = req_rob[u*3+:3];
      for (int k = 0; k < NROB; k++) begin
        older_than_e[k] = req_first_i[u] ? live_q[k]
                                         : live_q[k] && age(3'(k), head_q) < age(req_e, head_q);
      end
      if (req_valid_i[u] && (seq_valid[u] || ds_here[u])) begin
        unit_read_egs = req_first_i[u] ? ds_rds_i : rds_q[32'(req_e)*NEG+:NEG];
        for (int s = 0; s < NRD; s++) begin
          // reads of the EGs it must read, each EG of an aligned instruction
          // read by one standing micro-op
          if (req_rd_en_i[u*NRD+s]) assume (unit_read_egs[req_rd_addr_i[(u*NRD+s)*4+:4]]);
          if (req_rd_en_i[u*NRD+s] && u < NAL && !req_first_i[u])
            assume (!rread_q[32'(req_e)*NEG+32'(req_rd_addr_i[(u*NRD+s)*4+:4])]);
        end
        // writes only of EGs still to be granted, each once
        if (req_wr_en_i[u])
          assume (req_first_i[u] ? ds_clr_i[req_wr_addr_i[u*4+:4]]
                                 : need_q[32'(req_e)*NEG+32'(req_wr_addr_i[u*4+:4])]);
        // The WAR records pass a write of x once every older reader of x in
        // another unit has read it in an earlier cycle. This is the contract
        // of the records, which are not in the harness.
        if (req_wr_en_i[u] && req_wr_ok_i[u]) begin
          for (int k = 0; k < NROB; k++) begin
            if (older_than_e[k] && unit_q[k*3+:3] != 3'(u))
              assume (!rds_q[k*NEG+32'(req_wr_addr_i[u*4+:4])]
                      || rread_q[k*NEG+32'(req_wr_addr_i[u*4+:4])]);
          end
        end
      end
      // the last micro-op is granted once every read and write is
      if (fin_i[u] && seq_valid[u]) begin
        assume (need_d[32'(seq_rob[u*3+:3])*NEG+:NEG] == '0);
        assume ((rds_q[32'(seq_rob[u*3+:3])*NEG+:NEG] & ~rread_d[32'(seq_rob[u*3+:3])*NEG+:NEG]) == '0);
      end
      // A unit completes its older instruction once every write is made and
      // nothing of it is left in RD, EX or due. A load-store completion with
      // a memory fault may leave writes unmade, but none in flight.
      if (cpl_valid_i[u]) begin
        assume (held_q[u*2+:2] != 2'd0 && fin_q[cpl_rob[u*3+:3]]);
        assume (!(gnt[u] && req_rob[u*3+:3] == cpl_rob[u*3+:3]));
        assume (!(gnt_q1[u] && gnt_rob_q1[u*3+:3] == cpl_rob[u*3+:3]));
        assume (!(gnt_q2[u] && gnt_rob_q2[u*3+:3] == cpl_rob[u*3+:3]));
        if (u == 4 && cpl_fault_i)
          assume (in_flight[32'(cpl_rob[u*3+:3])*NEG+:NEG] == '0);
        else assume (owed_q[32'(cpl_rob[u*3+:3])*NEG+:NEG] == '0);
        for (int p = 0; p < NWR; p++) begin
          assume (!(due_valid[p] && due_rob[p*3+:3] == cpl_rob[u*3+:3] && due_unit[p*3+:3] == 3'(u)));
        end
        assume (!flush_i);
      end
      // A replay kills the unit whose micro-op in RD read a correctable word
      // or failed the guard vote, one cycle later in EX.
      if (replay_i[u]) assume (gnt_q1[u] && !lost_now[u] && !flush_i);
    end
    // only a write with an uncorrectable old word is suppressed
    for (int p = 0; p < NWR; p++) begin
      if (suppress_i[p]) assume (due_bad_i[p]);
    end
  end

  // CHECKED READS OF THE MICRO-OPS GRANTED IN THE LAST CYCLE
  logic [NUNIT*NRD-1:0] read_chk_q;
  logic [NUNIT*NRD-1:0] read_any_q;
  logic [NUNIT*NRD*4-1:0] read_addr_q;
  logic [NUNIT*3-1:0] read_rob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_chk_q  <= '0;
      read_any_q  <= '0;
      read_addr_q <= '0;
      read_rob_q  <= '0;
    end else begin
      for (int u = 0; u < NUNIT; u++) begin
        read_chk_q[u*NRD+:NRD] <= req_rd_en_i[u*NRD+:NRD] & req_rd_chk_i[u*NRD+:NRD] & {NRD{gnt[u]}};
        read_any_q[u*NRD+:NRD] <= req_rd_en_i[u*NRD+:NRD] & {NRD{gnt[u]}};
      end
      read_addr_q <= req_rd_addr_i;
      read_rob_q  <= req_rob;
    end
  end

  // READ RULE
  // In RD, a checked read of EG x, from an array port or a chain register,
  // finds no older in-flight writer whose write of x is still to be made.
  // An early-chain read takes the write that lands in its read cycle, so a
  // made write at x counts for it. If that write is suppressed instead, the
  // reader's micro-op must be killed in EX in the next cycle.
  logic [NUNIT*NRD-1:0] read_late;
  logic [NUNIT*NRD-1:0] early_unmade;
  logic [NUNIT*NRD-1:0] early_unmade_q;
  logic [NROB*NEG-1:0] landing;  // the entry's write of the EG is reported in this cycle
  logic [NROB*NEG-1:0] landing_made;
  logic [2:0] reader;
  logic [3:0] eg;

  always_comb begin
    landing = '0;
    landing_made = '0;
    for (int p = 0; p < NWR; p++) begin
      if (due_valid[p]) landing[32'(due_rob[p*3+:3])*NEG+32'(due_addr[p*4+:4])] = 1'b1;
      if (wp_made[p]) landing_made[32'(due_rob[p*3+:3])*NEG+32'(due_addr[p*4+:4])] = 1'b1;
    end
    read_late = '0;
    early_unmade = '0;
    for (int u = 0; u < NUNIT; u++) begin
      reader = read_rob_q[u*3+:3];
      for (int s = 0; s < NRD; s++) begin
        eg = read_addr_q[(u*NRD+s)*4+:4];
        if (read_chk_q[u*NRD+s]) begin
          for (int k = 0; k < NROB; k++) begin
            if (live_q[k] && age(3'(k), head_q) < age(reader, head_q) && owed_q[k*NEG+32'(eg)]) begin
              if (!(|opd_src[(u*NRD+s)*NSRC+NRD+NWR+:NWR]) || !landing[k*NEG+32'(eg)])
                read_late[u*NRD+s] = 1'b1;
              else if (!landing_made[k*NEG+32'(eg)]) early_unmade[u*NRD+s] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) early_unmade_q <= '0;
    else early_unmade_q <= early_unmade & {NUNIT * NRD{!squash && !flush_i}};
  end

  // WRITE ORDER
  // A reported write of EG x by instruction y finds every older in-flight
  // writer of x having reached it, no younger one having reached it, and
  // every older in-flight reader that must read x having read it in a
  // micro-op that stands. A read in RD finds no younger writer having
  // reached its EG.
  logic [NWR-1:0] write_early;
  logic [NWR-1:0] write_late;
  logic [NWR-1:0] write_before_read;
  logic [NUNIT*NRD-1:0] read_after_write;
  logic [2:0] writer;

  always_comb begin
    write_early = '0;
    write_late = '0;
    write_before_read = '0;
    for (int p = 0; p < NWR; p++) begin
      writer = due_rob[p*3+:3];
      eg = due_addr[p*4+:4];
      if (due_valid[p] && live_q[writer]) begin
        for (int k = 0; k < NROB; k++) begin
          if (3'(k) != writer && live_q[k]) begin
            if (age(3'(k), head_q) < age(writer, head_q)) begin
              if (clr_q[k*NEG+32'(eg)] && !reach_q[k*NEG+32'(eg)]) write_early[p] = 1'b1;
              if (rds_q[k*NEG+32'(eg)] && !rread_q[k*NEG+32'(eg)]) write_before_read[p] = 1'b1;
            end else if (reach_q[k*NEG+32'(eg)]) write_late[p] = 1'b1;
          end
        end
      end
    end
    read_after_write = '0;
    for (int u = 0; u < NUNIT; u++) begin
      reader = read_rob_q[u*3+:3];
      for (int s = 0; s < NRD; s++) begin
        eg = read_addr_q[(u*NRD+s)*4+:4];
        if (read_any_q[u*NRD+s] && live_q[reader]) begin
          for (int k = 0; k < NROB; k++) begin
            if (3'(k) != reader && live_q[k] && age(3'(k), head_q) > age(reader, head_q)
                && reach_q[k*NEG+32'(eg)])
              read_after_write[u*NRD+s] = 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  // Reads squashed in RD are repeated after the rewind, and a flush
  // discards every micro-op, so neither is judged.
  always_comb begin
    if (rst_ni && started_q) begin
      if (CHECK != 1) begin
        for (int u = 0; u < NUNIT; u++) begin
          if (gnt[u] && req_first_i[u]) assert (ds_here[u]);
        end
        for (int s = 0; s < NUNIT * NRD; s++) begin
          if (rd_chk[s]) assert (read_chk_q[s]);
          if (early_unmade_q[s]) assert (kill[s/NRD] || flush_i);
          if (CHECK == 0 && !squash && !flush_i) assert (!read_late[s]);
        end
      end else begin
        for (int p = 0; p < NWR; p++) begin
          assert (!write_early[p]);
          assert (!write_late[p]);
          assert (!write_before_read[p]);
        end
        for (int s = 0; s < NUNIT * NRD; s++) begin
          if (!squash && !flush_i) assert (!read_after_write[s]);
        end
      end
    end
  end

endmodule
