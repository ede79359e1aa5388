// In-flight table, per-EG hazard pairs, WAR records, generation table with parity, unit choice.
`include "rgv_widths.vh"

module rgv_issue_hazard (
    input  wire                                           clk_i,
    input  wire                                           rst_ni,
    input  wire                                           flush_i,
    // dispatch-stage instruction
    input  wire                                           issue_i,
    input  wire [                         `RGV_ROB_W-1:0] rob_tail_i,
    // units
    input  wire [                         `RGV_NUNIT-1:0] cpl_valid_i,
    input  wire [              `RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    input  wire [                        `RGV_UNIT_W-1:0] unit_i,
    input  wire [                          `RGV_NREG-1:0] dst_i,
    input  wire [                          `RGV_NREG-1:0] src_i,
    input  wire                                           aligned_i,
    input  wire [                        `RGV_LMUL_W-1:0] emul_i,
    input  wire                                           mask_i,
    input  wire                                           body_i,
    input  wire [                         `RGV_GEG_W-1:0] first_i,
    input  wire [                         `RGV_GEG_W-1:0] last_i,
    input  wire [                         `RGV_NUNIT-1:0] ex_busy_i,
    input  wire [                         `RGV_NUNIT-1:0] ex_idle_i,
    input  wire [                           `RGV_NAL-1:0] ex_pub_valid_i,
    input  wire [                `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input  wire [                `RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input  wire [                           `RGV_NAL-1:0] ex_pub_done_valid_i,
    input  wire [                `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    // unit choice and records
    output wire                                           go_o,
    output wire [                         `RGV_NUNIT-1:0] target_o,
    output wire [                        `RGV_UNIT_W-1:0] target_index_o,
    output wire [                         `RGV_NUNIT-1:0] prod_units_o,
    output wire [                           `RGV_NAL-1:0] war_valid_o,
    output wire [                `RGV_NAL*`RGV_ROB_W-1:0] war_rob_o,
    output wire                                           first_hold_o,
    // generation table
    output wire [`RGV_ROB_DEPTH*`RGV_NREG*`RGV_OWN_W-1:0] own_o,
    output wire                                           fault_o
);

  `include "rgv_defines.vh"

  localparam integer NU = RGV_NUNIT;
  localparam integer NA = 3;  // aligned units: ALU 0, ALU 1, multiply
  localparam integer ROB_W = RGV_ROB_W;
  localparam integer DEPTH = RGV_ROB_DEPTH;
  localparam integer NREG = RGV_NREG;
  localparam integer EGI_W = RGV_GEG_W;  // EG index within a register group
  localparam integer POS_W = RGV_GEG_W + 1;  // published position, up to a whole group
  localparam integer OWN_W = 2;  // generation count
  localparam [RGV_UNIT_W-1:0] UNIT_NONE = RGV_UNIT_NONE[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU0 = RGV_UNIT_ALU0[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU1 = RGV_UNIT_ALU1[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_LSU = RGV_UNIT_LSU[RGV_UNIT_W-1:0];

  function [NU-1:0] unit_onehot;
    input [RGV_UNIT_W-1:0] unit;
    begin
      unit_onehot = (unit <= UNIT_LSU) ? ({{(NU - 1) {1'b0}}, 1'b1} << unit) : {NU{1'b0}};
    end
  endfunction

  wire [RGV_UNIT_W-1:0] target_index;

  // LAST INSTRUCTION PER UNIT
  // A flush clears them with their parity. Every in-flight entry is gone then, and the
  // next dispatch to a unit writes its index before any record can name it.
  reg [NU*ROB_W-1:0] last_rob_q;
  reg [NU-1:0] last_par_q;
  reg [NU-1:0] last_err;
  integer last_unit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rob_q <= {NU * ROB_W{1'b0}};
      last_par_q <= {NU{1'b0}};
    end else if (flush_i) begin
      last_rob_q <= {NU * ROB_W{1'b0}};
      last_par_q <= {NU{1'b0}};
    end else if (issue_i) begin
      for (last_unit = 0; last_unit < NU; last_unit = last_unit + 1) begin
        if (target_index == last_unit[RGV_UNIT_W-1:0]) begin
          last_rob_q[last_unit*ROB_W+:ROB_W] <= rob_tail_i;
          last_par_q[last_unit] <= ^rob_tail_i;
        end
      end
    end
  end

  always @* begin
    for (last_unit = 0; last_unit < NU; last_unit = last_unit + 1) begin
      last_err[last_unit] = ^{last_par_q[last_unit], last_rob_q[last_unit*ROB_W+:ROB_W]};
    end
  end

  // IN-FLIGHT TABLE
  // Each entry reports, as unit bit vectors, the older readers and writers of the
  // new destination that keep a whole-instruction hold, so the hold can be judged
  // for either ALU as the target.
  wire [NU-1:0] war_bad_hit[0:DEPTH];  // reader outside the per-EG pairs, by unit
  wire [NU-1:0] waw_unit_hit[0:DEPTH];  // writer that allows only its own unit
  wire [DEPTH:0] waw_any_bad;  // writer that allows no unit
  wire [DEPTH-1:0] waw_hits;  // writers that meet the destination
  wire [NU-1:0] prod_unit_hit[0:DEPTH];
  wire [DEPTH-1:0] rec_hit[0:NA-1];  // per-EG reader, by aligned unit
  wire [DEPTH-1:0] fly_err;  // entry fails its check

  // Parity of the fields written at dispatch. The unit's own bit follows the unit choice
  // through a mux of its own, so it adds nothing to the end of that path.
  wire fly_par = ^{dst_i, src_i, aligned_i, emul_i, mask_i, body_i, first_i, last_i};
  wire fly_unit_par;

  assign war_bad_hit[0] = {NU{1'b0}};
  assign waw_unit_hit[0] = {NU{1'b0}};
  assign waw_any_bad[0] = 1'b0;
  assign prod_unit_hit[0] = {NU{1'b0}};

  genvar slot;
  genvar unit;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_fly
      localparam [ROB_W-1:0] SLOT_INDEX = slot;
      reg                   valid_q;
      reg  [RGV_UNIT_W-1:0] unit_q;
      reg  [      NREG-1:0] dst_q;
      reg  [      NREG-1:0] src_q;
      reg                   aligned_q;
      reg  [RGV_LMUL_W-1:0] emul_q;
      reg                   mask_q;
      reg                   body_q;
      reg  [     EGI_W-1:0] first_q;
      reg  [     EGI_W-1:0] last_q;
      reg                   valid_chk_q;  // second copy of valid_q
      reg                   unit_par_q;
      reg                   par_q;
      wire                  set = issue_i && (rob_tail_i == SLOT_INDEX);
      wire [        NU-1:0] done_hit;

      for (unit = 0; unit < NU; unit = unit + 1) begin : g_cpl
        assign done_hit[unit] = cpl_valid_i[unit] && (cpl_rob_i[unit*ROB_W+:ROB_W] == SLOT_INDEX);
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q   <= 1'b0;
          unit_q    <= UNIT_NONE;
          dst_q     <= {NREG{1'b0}};
          src_q     <= {NREG{1'b0}};
          aligned_q <= 1'b0;
          emul_q    <= RGV_LMUL_1;
          mask_q    <= 1'b0;
          body_q    <= 1'b0;
          first_q   <= {EGI_W{1'b0}};
          last_q    <= {EGI_W{1'b0}};
        end else if (flush_i) begin
          valid_q <= 1'b0;
        end else if (set) begin
          valid_q   <= 1'b1;
          unit_q    <= target_index;
          dst_q     <= dst_i;
          src_q     <= src_i;
          aligned_q <= aligned_i;
          emul_q    <= emul_i;
          mask_q    <= mask_i;
          body_q    <= body_i;
          first_q   <= first_i;
          last_q    <= last_i;
        end else if (done_hit != {NU{1'b0}}) begin
          valid_q <= 1'b0;
        end
      end

      // CHECK BITS
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_chk_q <= 1'b0;
          unit_par_q  <= ^UNIT_NONE;
          par_q       <= ^RGV_LMUL_1;
        end else if (flush_i) begin
          valid_chk_q <= 1'b0;
        end else if (set) begin
          valid_chk_q <= 1'b1;
          unit_par_q  <= fly_unit_par;
          par_q       <= fly_par;
        end else if (done_hit != {NU{1'b0}}) begin
          valid_chk_q <= 1'b0;
        end
      end

      // Fields are checked only while the entry is valid, so the flush also ends a report
      // for an upset field. The valid bit is checked against its copy always.
      assign fly_err[slot] = (valid_q != valid_chk_q) ||
          (valid_q && (^{unit_par_q, unit_q} || ^{par_q, dst_q, src_q, aligned_q, emul_q, mask_q, body_q,
                                                   first_q, last_q}));

      // pairs against this entry
      wire war_hit = valid_q && ((src_q & dst_i) != {NREG{1'b0}});
      wire war_per_eg = aligned_q && aligned_i && (emul_q == emul_i) && !(mask_q && dst_i[0]);
      wire waw_hit = valid_q && ((dst_q & dst_i) != {NREG{1'b0}});
      wire waw_same = (dst_q == dst_i) && (body_q == body_i) && (first_q == first_i) && (last_q == last_i);
      wire prod_hit = valid_q && ((dst_q & src_i) != {NREG{1'b0}});

      assign war_bad_hit[slot+1] = war_bad_hit[slot] |
          ((war_hit && !war_per_eg) ? unit_onehot(unit_q) : {NU{1'b0}});
      assign waw_unit_hit[slot+1] = waw_unit_hit[slot] |
          ((waw_hit && waw_same && !(aligned_q && aligned_i)) ? unit_onehot(unit_q) : {NU{1'b0}});
      assign waw_any_bad[slot+1] = waw_any_bad[slot] || (waw_hit && !waw_same);
      assign waw_hits[slot] = waw_hit;
      assign prod_unit_hit[slot+1] = prod_unit_hit[slot] | (prod_hit ? unit_onehot(unit_q) : {NU{1'b0}});

      for (unit = 0; unit < NA; unit = unit + 1) begin : g_rec
        assign rec_hit[unit][slot] = war_hit && war_per_eg && (unit_q == unit);
      end
    end
  endgenerate

  wire [NU-1:0] war_bad_units = war_bad_hit[DEPTH];
  wire [NU-1:0] waw_units = waw_unit_hit[DEPTH];
  // a second in-flight writer of the destination takes its one free generation
  wire waw_two = (waw_hits & (waw_hits - {{(DEPTH - 1) {1'b0}}, 1'b1})) != {DEPTH{1'b0}};
  wire waw_block_all = waw_any_bad[DEPTH] || waw_two;
  wire [NU-1:0] prod_units = prod_unit_hit[DEPTH];

  // HOLD PER TARGET
  // An older reader or writer in the target unit itself is sequenced ahead of the
  // new instruction there, so it holds nothing.
  function unit_blocked;
    input [NU-1:0] candidate;
    begin
      unit_blocked = waw_block_all || ((war_bad_units & ~candidate) != {NU{1'b0}}) ||
          ((waw_units & ~candidate) != {NU{1'b0}});
    end
  endfunction

  // UNIT SELECTION
  // An idle ALU goes first, ALU 0 first, then one that can take a second instruction.
  wire alu = (unit_i == UNIT_ALU0);
  wire [NU-1:0] alu0_bit = unit_onehot(UNIT_ALU0);
  wire [NU-1:0] alu1_bit = unit_onehot(UNIT_ALU1);
  wire alu0_ok = !ex_busy_i[RGV_UNIT_ALU0] && !unit_blocked(alu0_bit);
  wire alu1_ok = !ex_busy_i[RGV_UNIT_ALU1] && !unit_blocked(alu1_bit);
  wire alu0_idle = alu0_ok && ex_idle_i[RGV_UNIT_ALU0];
  wire alu1_idle = alu1_ok && ex_idle_i[RGV_UNIT_ALU1];
  wire alu1_pick = alu1_idle ? !alu0_idle : (alu1_ok && !alu0_ok);
  wire alu0_pick = alu0_ok && !alu1_pick;
  wire [NU-1:0] alu_target = alu0_pick ? alu0_bit : alu1_pick ? alu1_bit : {NU{1'b0}};

  wire [NU-1:0] own_unit = unit_onehot(unit_i);
  wire own_ok = ((own_unit & ~ex_busy_i) != {NU{1'b0}}) && !unit_blocked(own_unit);
  wire [NU-1:0] target = alu ? alu_target : (own_ok ? own_unit : {NU{1'b0}});

  assign target_index = (alu && alu1_pick) ? UNIT_ALU1 : unit_i;
  assign fly_unit_par = (alu && alu1_pick) ? ^UNIT_ALU1 : ^unit_i;

  // WAR RECORDS
  // The youngest older per-EG reader in each aligned unit: the unit's last
  // instruction if that reads the destination, otherwise the one other entry of
  // the unit that does (a unit holds two instructions at most).
  reg [NA-1:0] rec_valid;
  reg [NA*ROB_W-1:0] rec_rob;
  reg [ROB_W-1:0] rec_last;
  reg [ROB_W-1:0] rec_other;
  integer rec_unit;
  integer rec_slot;

  always @* begin
    rec_valid = {NA{1'b0}};
    rec_rob = {NA * ROB_W{1'b0}};
    for (rec_unit = 0; rec_unit < NA; rec_unit = rec_unit + 1) begin
      rec_last = last_rob_q[rec_unit*ROB_W+:ROB_W];
      rec_other = {ROB_W{1'b0}};
      for (rec_slot = 0; rec_slot < DEPTH; rec_slot = rec_slot + 1) begin
        if (rec_hit[rec_unit][rec_slot] && (rec_slot[ROB_W-1:0] != rec_last))
          rec_other = rec_other | rec_slot[ROB_W-1:0];
      end
      rec_valid[rec_unit] = (rec_hit[rec_unit] != {DEPTH{1'b0}}) && !target[rec_unit];
      rec_rob[rec_unit*ROB_W+:ROB_W] = rec_hit[rec_unit][rec_last] ? rec_last : rec_other;
    end
  end

  // FIRST MICRO-OP HOLD
  // A record that already passes for the first EG does not hold the first micro-op.
  reg [NA-1:0] rec_pass;
  reg [ROB_W-1:0] pass_rob;
  reg [POS_W-1:0] pass_pos;
  integer pass_unit;

  always @* begin
    for (pass_unit = 0; pass_unit < NA; pass_unit = pass_unit + 1) begin
      pass_rob = rec_rob[pass_unit*ROB_W+:ROB_W];
      pass_pos = ex_pub_pos_i[pass_unit*POS_W+:POS_W];
      rec_pass[pass_unit] = (ex_pub_valid_i[pass_unit]
          && ex_pub_rob_i[pass_unit*ROB_W+:ROB_W] == pass_rob
          && pass_pos > {{(POS_W - EGI_W) {1'b0}}, first_i})
          || (ex_pub_done_valid_i[pass_unit]
          && ex_pub_done_rob_i[pass_unit*ROB_W+:ROB_W] == pass_rob);
    end
  end

  assign first_hold_o = (rec_valid & ~rec_pass) != {NA{1'b0}};
  assign war_valid_o = rec_valid;
  assign war_rob_o = rec_rob;

  // GENERATION TABLE
  // own[e][r] counts the in-flight writers of r that are e or younger, saturating
  // at 3. Every field carries a parity bit, and all of them are checked each cycle.
  reg [DEPTH*NREG*OWN_W-1:0] own_q;
  reg [DEPTH*NREG-1:0] own_par_q;
  reg [DEPTH*NREG*OWN_W-1:0] own_d;
  reg [DEPTH*NREG-1:0] own_par_d;
  reg [DEPTH*NREG-1:0] own_err;
  reg [OWN_W-1:0] own_next;
  reg fault_q;
  integer gen_entry;
  integer gen_reg;

  always @* begin
    for (gen_entry = 0; gen_entry < DEPTH; gen_entry = gen_entry + 1) begin
      for (gen_reg = 0; gen_reg < NREG; gen_reg = gen_reg + 1) begin
        own_next = own_q[(gen_entry*NREG+gen_reg)*OWN_W+:OWN_W];
        if (rob_tail_i == gen_entry[ROB_W-1:0]) begin
          own_next = {1'b0, dst_i[gen_reg]};
        end else if (dst_i[gen_reg] && (own_next != {OWN_W{1'b1}})) begin
          own_next = own_next + {{(OWN_W - 1) {1'b0}}, 1'b1};
        end
        own_d[(gen_entry*NREG+gen_reg)*OWN_W+:OWN_W] = own_next;
        own_par_d[gen_entry*NREG+gen_reg] = ^own_next;
      end
    end
  end

  // A flush frees every entry. It also clears the table, so a field upset that
  // raised the fault does not raise it again after the trap.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= {DEPTH * NREG * OWN_W{1'b0}};
      own_par_q <= {DEPTH * NREG{1'b0}};
    end else if (flush_i) begin
      own_q <= {DEPTH * NREG * OWN_W{1'b0}};
      own_par_q <= {DEPTH * NREG{1'b0}};
    end else if (issue_i) begin
      own_q <= own_d;
      own_par_q <= own_par_d;
    end
  end

  always @* begin
    for (gen_entry = 0; gen_entry < DEPTH * NREG; gen_entry = gen_entry + 1) begin
      own_err[gen_entry] = ^{own_par_q[gen_entry], own_q[gen_entry*OWN_W+:OWN_W]};
    end
  end

  // FAULT
  // The generation table, the in-flight table and the last-instruction registers report
  // together. An upset value stays wrong until the flush clears it, so the fault is
  // reported once: a second report after the trap would be held and taken at the
  // handler's first instruction.
  reg fault_seen_q;
  wire table_err = (own_err != {DEPTH * NREG{1'b0}}) || (fly_err != {DEPTH{1'b0}}) ||
      (last_err != {NU{1'b0}});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
      fault_seen_q <= 1'b0;
    end else if (flush_i) begin
      fault_q <= 1'b0;
      fault_seen_q <= 1'b0;
    end else begin
      fault_q <= table_err && !fault_seen_q && !fault_q;
      fault_seen_q <= fault_seen_q || fault_q;
    end
  end

  assign own_o = own_q;
  assign fault_o = fault_q;

  assign go_o = target != {NU{1'b0}};
  assign target_o = target;
  assign target_index_o = target_index;
  assign prod_units_o = prod_units;

endmodule
