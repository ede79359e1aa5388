// Formal harness: no checked source read reaches the read stage before every older in-flight writer of its EG has written it.
module rgv_read_rule_fv #(
    parameter int NREG  = 8,
    parameter int EGS   = 2,
    parameter int NUNIT = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // dispatch of one instruction
    input logic                 ds_valid_i,
    input logic [          2:0] ds_unit_i,
    input logic [          2:0] ds_rob_i,
    input logic [     NREG-1:0] ds_dst_i,    // destination group
    input logic [     NREG-1:0] ds_src_i,    // source groups read with a check
    input logic [NREG*EGS-1:0] ds_clr_i,    // EGs it will write

    // units
    input logic [      NUNIT-1:0] done_i,      // the unit has issued its last micro-op
    input logic [      NUNIT-1:0] req_valid_i,
    input logic [      NUNIT-1:0] req_first_i,
    input logic [    NUNIT*3-1:0] req_rd_en_i,
    input logic [  NUNIT*3*4-1:0] req_rd_addr_i,
    input logic [    NUNIT*3-1:0] req_rd_chk_i,
    input logic [      NUNIT-1:0] req_wr_en_i,
    input logic [    NUNIT*4-1:0] req_wr_addr_i,
    input logic [NUNIT*NUNIT-1:0] req_prod_i,
    input logic [      NUNIT-1:0] cpl_valid_i,
    input logic [    NUNIT*3-1:0] cpl_rob_i,

    // register file and commit
    input logic [NUNIT-1:0] kill_i,
    input logic             hold_i,
    input logic             clear_busy_i,
    input logic [      2:0] rob_head_i,
    input logic [      5:0] ul_used_i
);

  localparam int NEG = NREG * EGS;
  localparam int EGA_W = 4;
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
  logic [NRD-1:0] rd_valid;
  logic [NRD*EGA_W-1:0] rd_addr;
  logic [NUNIT*NRD-1:0] rd_chk;
  logic [NUNIT*NRD*NSRC-1:0] opd_src;
  logic [NWR-1:0] due_valid;
  logic [NWR*EGA_W-1:0] due_addr;
  logic [NWR*3-1:0] due_rob;
  logic [NUNIT*3-1:0] req_rob;
  wire squash = |kill_i;
  logic [NUNIT-1:0] unit_busy_q;
  logic [NUNIT*3-1:0] unit_rob_q;
  logic [NUNIT-1:0] unit_busy;
  logic [NUNIT-1:0] ds_here;

  /* verilator lint_off PINCONNECTEMPTY */
  rgv_sb #(
      .NREG(NREG),
      .EGS (EGS)
  ) u_sb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .ds_valid_i(ds_valid_i),
      .ds_inc_i  (ds_clr_i),
      .wb_valid_i(due_valid),
      .wb_addr_i ({3'b000, due_addr[EGA_W+:EGA_W], 3'b000, due_addr[0+:EGA_W]}),
      .pend_o    (sb_pend),
      .fault_o   ()
  );

  rgv_vrf_arb #(
      .NUNIT    (NUNIT),
      .NRD      (NRD),
      .NWR      (NWR),
      .NEG      (NEG),
      .EGA_W    (EGA_W),
      .EGS      (EGS),
      .ROB_W    (3),
      .UNIT_W   (3),
      .DEPTH    (DEPTH)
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
      .req_wr_ok_i  ({NUNIT{1'b1}}),
      .req_prod_i   (req_prod_i),
      .ds_valid_i   (ds_here),
      .ds_prod_i    (ds_prod),
      .gnt_o        (gnt),
      .gnt_hold_i   (hold_i || squash),
      .clear_busy_i (clear_busy_i),
      .rob_head_i   (rob_head_i),
      .sb_pend_i    (sb_pend),
      .iss_own_i    (iss_own),
      .ul_used_i    (ul_used_i),
      .kill_i       (kill_i),
      .drain_i      ({NUNIT{1'b0}}),
      .squash_i     (squash),
      .flush_i      (1'b0),
      .busy_o       (),
      .rd_valid_o   (rd_valid),
      .rd_sel_o     (),
      .rd_addr_o    (rd_addr),
      .rd_chk_o     (rd_chk),
      .rd_own_o     (),
      .rd_early_o   (),
      .opd_src_o    (opd_src),
      .due_valid_o  (due_valid),
      .due_unit_o   (),
      .due_addr_o   (due_addr),
      .due_rob_o    (due_rob),
      .next_valid_o (),
      .next_addr_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // UNIT STATE
  // A unit holds one instruction while it issues micro-ops. An idle unit may
  // present the staged first micro-op of the instruction in the dispatch
  // stage, whose ROB index is the ROB tail, ds_rob.

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      ds_here[u] = ds_valid_i && ds_unit_i == 3'(u);
      unit_busy[u] = unit_busy_q[u] || ds_here[u];
      req_rob[u*3+:3] = (req_first_i[u] || ds_here[u]) ? ds_rob_i : unit_rob_q[u*3+:3];
    end
  end

  // IN-FLIGHT INSTRUCTIONS BY ROB INDEX
  // need: EGs still to be granted a write. owed: EGs not yet written.
  logic [NROB-1:0] live_q;
  logic [NROB*3-1:0] live_unit_q;
  logic [NROB*NREG-1:0] live_dst_q;
  logic [NROB*NREG-1:0] live_src_q;
  logic [NROB*NEG-1:0] need_q;
  logic [NROB*NEG-1:0] owed_q;
  logic [NROB*NEG-1:0] clr_q;  // EGs each instruction was dispatched to write

  // GENERATION TABLE
  // own[e][r]: in-flight writers of register r that are e itself or younger.
  logic [NROB*NREG*2-1:0] own_q;
  logic [NROB*NREG*2-1:0] own_d;

  always_comb begin
    own_d = own_q;
    if (ds_valid_i) begin
      for (int k = 0; k < NROB; k++) begin
        for (int r = 0; r < NREG; r++) begin
          if (3'(k) == ds_rob_i) own_d[(k*NREG+r)*2+:2] = {1'b0, ds_dst_i[r]};
          else if (ds_dst_i[r] && own_q[(k*NREG+r)*2+:2] != 2'd3)
            own_d[(k*NREG+r)*2+:2] = own_q[(k*NREG+r)*2+:2] + 2'd1;
        end
      end
    end
  end

  assign iss_own = own_q;

  // GRANT HISTORY
  // A kill takes back the unit's write granted two cycles ago, a squash
  // every write granted in the last cycle.
  logic [NUNIT-1:0] gnt_wr_q1;
  logic [NUNIT-1:0] gnt_wr_q2;
  logic [NUNIT-1:0] gnt_q1;
  logic [NUNIT-1:0] gnt_q2;
  logic [NUNIT*4-1:0] gnt_addr_q1;
  logic [NUNIT*4-1:0] gnt_addr_q2;
  logic [NUNIT*3-1:0] gnt_rob_q1;
  logic [NUNIT*3-1:0] gnt_rob_q2;

  // NEXT STATE OF THE WRITE OBLIGATIONS
  // The dispatch goes first, so that a first micro-op granted in the dispatch
  // cycle takes its EG off the new instruction's obligations.
  logic [NROB*NEG-1:0] need_d;
  logic [NROB*NEG-1:0] owed_d;
  logic [NROB-1:0] cpl_here;

  always_comb begin
    need_d = need_q;
    owed_d = owed_q;
    if (ds_valid_i) begin
      need_d[32'(ds_rob_i)*NEG+:NEG] = ds_clr_i;
      owed_d[32'(ds_rob_i)*NEG+:NEG] = ds_clr_i;
    end
    for (int u = 0; u < NUNIT; u++) begin
      if (gnt[u] && req_wr_en_i[u])
        need_d[32'(req_rob[u*3+:3])*NEG+32'(req_wr_addr_i[u*4+:4])] = 1'b0;
      if (kill_i[u] && gnt_wr_q2[u])
        need_d[32'(gnt_rob_q2[u*3+:3])*NEG+32'(gnt_addr_q2[u*4+:4])] = 1'b1;
      if (squash && gnt_wr_q1[u])
        need_d[32'(gnt_rob_q1[u*3+:3])*NEG+32'(gnt_addr_q1[u*4+:4])] = 1'b1;
    end
    for (int p = 0; p < NWR; p++) begin
      if (due_valid[p]) owed_d[32'(due_rob[p*3+:3])*NEG+32'(due_addr[p*4+:4])] = 1'b0;
    end
    for (int k = 0; k < NROB; k++) begin
      cpl_here[k] = 1'b0;
      for (int u = 0; u < NUNIT; u++) begin
        if (cpl_valid_i[u] && cpl_rob_i[u*3+:3] == 3'(k)) cpl_here[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_busy_q <= '0;
      unit_rob_q <= '0;
      live_q <= '0;
      live_unit_q <= '0;
      live_dst_q <= '0;
      live_src_q <= '0;
      clr_q <= '0;
      own_q <= '0;
      need_q <= '0;
      owed_q <= '0;
      gnt_wr_q1 <= '0;
      gnt_wr_q2 <= '0;
      gnt_q1 <= '0;
      gnt_q2 <= '0;
      gnt_addr_q1 <= '0;
      gnt_addr_q2 <= '0;
      gnt_rob_q1 <= '0;
      gnt_rob_q2 <= '0;
    end else begin
      for (int u = 0; u < NUNIT; u++) begin
        if (ds_here[u]) begin
          unit_busy_q[u] <= 1'b1;
          unit_rob_q[u*3+:3] <= ds_rob_i;
        end else if (done_i[u]) begin
          unit_busy_q[u] <= 1'b0;
        end
      end
      for (int k = 0; k < NROB; k++) begin
        if (cpl_here[k]) live_q[k] <= 1'b0;
      end
      if (ds_valid_i) begin
        live_q[ds_rob_i] <= 1'b1;
        live_unit_q[32'(ds_rob_i)*3+:3] <= ds_unit_i;
        live_dst_q[32'(ds_rob_i)*NREG+:NREG] <= ds_dst_i;
        live_src_q[32'(ds_rob_i)*NREG+:NREG] <= ds_src_i;
        clr_q[32'(ds_rob_i)*NEG+:NEG] <= ds_clr_i;
      end
      need_q <= need_d;
      owed_q <= owed_d;
      own_q <= own_d;
      gnt_q1 <= gnt;
      gnt_q2 <= gnt_q1 & ~{NUNIT{squash}};
      gnt_wr_q1 <= gnt & req_wr_en_i;
      gnt_wr_q2 <= gnt_wr_q1 & ~{NUNIT{squash}};
      gnt_addr_q1 <= req_wr_addr_i;
      gnt_addr_q2 <= gnt_addr_q1;
      gnt_rob_q1 <= req_rob;
      gnt_rob_q2 <= gnt_rob_q1;
    end
  end

  // DISPATCH AND UNIT PROTOCOL
  // One dispatch per cycle, to an idle unit, under the WAR and WAW rules.
  // ds_prod names the units of the in-flight writers of a source, without
  // the receiving unit. A unit reads with a check only its instruction's
  // source groups, its own destination included, writes only EGs it still
  // has to write, and is done only once all its writes are granted and its
  // last micro-op has left EX. A first request comes only from an idle unit.
  // An instruction completes once all its writes have landed.
  logic started_q;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  logic [2:0] tail_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tail_q <= '0;
    else if (ds_valid_i) tail_q <= tail_q + 3'd1;
  end

  logic [NUNIT*NREG-1:0] unit_src;
  logic [NREG-1:0] live_srcs;
  logic [NREG-1:0] other_dsts;
  logic [NEG-1:0] dst_egs;
  int same_writers;
  logic same_shape;

  always_comb begin
    assume (started_q || !rst_ni);
    live_srcs = '0;
    other_dsts = '0;
    ds_prod = '0;
    same_writers = 0;
    same_shape = 1'b1;
    for (int k = 0; k < NROB; k++) begin
      if (live_q[k]) begin
        live_srcs = live_srcs | live_src_q[k*NREG+:NREG];
        if (live_unit_q[k*3+:3] != ds_unit_i) other_dsts = other_dsts | live_dst_q[k*NREG+:NREG];
        else if ((live_dst_q[k*NREG+:NREG] & ds_dst_i) != '0) begin
          same_writers = same_writers + 1;
          if (live_dst_q[k*NREG+:NREG] != ds_dst_i || clr_q[k*NEG+:NEG] != ds_clr_i)
            same_shape = 1'b0;
        end
        if ((live_dst_q[k*NREG+:NREG] & ds_src_i) != '0) ds_prod[live_unit_q[k*3+:3]] = 1'b1;
      end
    end
    if (ds_valid_i) ds_prod[ds_unit_i] = 1'b0;
    for (int x = 0; x < NEG; x++) dst_egs[x] = ds_dst_i[x/EGS];
    for (int u = 0; u < NUNIT; u++) begin
      unit_src[u*NREG+:NREG] = req_first_i[u] ? ds_src_i : live_src_q[32'(unit_rob_q[u*3+:3])*NREG+:NREG];
    end

    if (ds_valid_i) begin
      assume (ds_unit_i < 3'(NUNIT));
      assume (!unit_busy_q[ds_unit_i]);
      assume (!live_q[ds_rob_i]);
      // the ROB allocates at its tail
      assume (ds_rob_i == tail_q);
      assume ((ds_dst_i & live_srcs) == '0);
      assume ((ds_dst_i & other_dsts) == '0);
      // a second writer in the same unit writes the same EGs of the same group
      assume (same_writers <= 1 && same_shape);
      assume ((ds_clr_i & ~dst_egs) == '0);
    end

    for (int u = 0; u < NUNIT; u++) begin
      if (req_first_i[u]) assume (!unit_busy_q[u]);
      if (req_valid_i[u] && !req_first_i[u]) assume (unit_busy_q[u]);
      if (req_valid_i[u] && (unit_busy_q[u] || ds_here[u])) begin
        for (int s = 0; s < NRD; s++) begin
          if (req_rd_en_i[u*NRD+s] && req_rd_chk_i[u*NRD+s])
            assume (unit_src[u*NREG+32'(req_rd_addr_i[(u*NRD+s)*4+:4])/EGS]);
        end
        if (req_wr_en_i[u])
          assume (req_first_i[u] ? ds_clr_i[req_wr_addr_i[u*4+:4]]
                                 : need_q[32'(req_rob[u*3+:3])*NEG+32'(req_wr_addr_i[u*4+:4])]);
      end
      if (done_i[u]) begin
        assume (unit_busy_q[u] && !ds_here[u] && !gnt_q1[u] && !gnt_q2[u] && !gnt[u]);
        assume (need_q[32'(unit_rob_q[u*3+:3])*NEG+:NEG] == '0);
      end
      if (kill_i[u]) assume (gnt_q2[u]);
      if (cpl_valid_i[u]) begin
        assume (live_q[cpl_rob_i[u*3+:3]] && live_unit_q[32'(cpl_rob_i[u*3+:3])*3+:3] == 3'(u));
        assume (!(unit_busy[u] && req_rob[u*3+:3] == cpl_rob_i[u*3+:3]));
        assume (owed_d[32'(cpl_rob_i[u*3+:3])*NEG+:NEG] == '0);
      end
    end
  end

  // CHECKED READS OF THE MICRO-OPS GRANTED IN THE LAST CYCLE
  logic [NUNIT*NRD-1:0] read_chk_q;
  logic [NUNIT*NRD*4-1:0] read_addr_q;
  logic [NUNIT*3-1:0] read_rob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_chk_q <= '0;
      read_addr_q <= '0;
      read_rob_q <= '0;
    end else begin
      for (int u = 0; u < NUNIT; u++) begin
        read_chk_q[u*NRD+:NRD] <= req_rd_en_i[u*NRD+:NRD] & req_rd_chk_i[u*NRD+:NRD] & {NRD{gnt[u]}};
      end
      read_addr_q <= req_rd_addr_i;
      read_rob_q <= req_rob;
    end
  end

  // EGS STILL OWED BY AN IN-FLIGHT WRITER OTHER THAN EACH READER
  // A reader's own writes to an EG it also reads are not judged here. The
  // dispatch assumptions keep every other live writer of a register older
  // than its live readers. An early-chain read takes the write that lands in
  // its read cycle, so that write counts as made for it.
  logic [NUNIT*NEG-1:0] owed_other;
  logic [NUNIT*NEG-1:0] owed_after;
  logic [NROB*NEG-1:0] owed_left;
  always_comb begin
    owed_left = owed_q;
    for (int p = 0; p < NWR; p++) begin
      if (due_valid[p]) owed_left[32'(due_rob[p*3+:3])*NEG+32'(due_addr[p*4+:4])] = 1'b0;
    end
    owed_other = '0;
    owed_after = '0;
    for (int u = 0; u < NUNIT; u++) begin
      for (int k = 0; k < NROB; k++) begin
        if (read_rob_q[u*3+:3] != 3'(k)) begin
          owed_other[u*NEG+:NEG] = owed_other[u*NEG+:NEG] | owed_q[k*NEG+:NEG];
          owed_after[u*NEG+:NEG] = owed_after[u*NEG+:NEG] | owed_left[k*NEG+:NEG];
        end
      end
    end
  end

  // PROPERTIES
  // In the read stage, a checked read of EG x, from an array port or from a
  // chain register, finds no other in-flight writer that has not yet written
  // x. A checked read on an array port is one that was granted. A first
  // micro-op is granted only with its unit's dispatch.
  always_comb begin
    if (rst_ni && started_q) begin
      for (int u = 0; u < NUNIT; u++) begin
        if (gnt[u] && req_first_i[u]) assert (ds_here[u]);
      end
    end
    if (rst_ni && started_q && !squash) begin
      for (int s = 0; s < NUNIT * NRD; s++) begin
        if (rd_chk[s]) assert (read_chk_q[s]);
      end
      for (int u = 0; u < NUNIT; u++) begin
        for (int s = 0; s < NRD; s++) begin
          if (read_chk_q[u*NRD+s]) begin
            if (|opd_src[(u*NRD+s)*NSRC+NRD+NWR+:NWR])
              assert (!owed_after[u*NEG+32'(read_addr_q[(u*NRD+s)*4+:4])]);
            else assert (!owed_other[u*NEG+32'(read_addr_q[(u*NRD+s)*4+:4])]);
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && started_q) begin
      cover (read_chk_q[0] && read_chk_q[4] && read_addr_q[0+:4] == read_addr_q[16+:4]);
      cover (rd_valid[0] && rd_chk[0] && live_q[3] && live_q[5] && !clear_busy_i);
      // an early-chain read
      cover (read_chk_q[0] && |opd_src[NRD+NWR+:NWR]);
      // two writers of one register in flight
      cover (sb_pend[1:0] == 2'd2);
      // a checked read of the reader's own destination, which it still owes
      cover (read_chk_q[0] && owed_q[32'(read_rob_q[0+:3])*NEG+32'(read_addr_q[0+:4])]);
      // a first micro-op granted in its dispatch cycle
      cover (gnt[1] && req_first_i[1] && req_rd_en_i[3] && req_rd_chk_i[3]);
      // a consumer reads an EG that its producer, still in flight, has written
      for (int k = 0; k < NROB; k++) begin
        cover (read_chk_q[0] && live_q[k] && clr_q[k*NEG+32'(read_addr_q[0+:4])]);
      end
    end
  end

endmodule
