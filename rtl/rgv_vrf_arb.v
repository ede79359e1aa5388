// Register-file port arbiter: grants whole micro-ops and keeps the write-port reservations.
`include "rgv_widths.vh"

module rgv_vrf_arb #(
    parameter integer NUNIT     = 5,
    parameter integer NRD       = 3,
    parameter integer NWR       = 2,
    parameter integer NEG       = 128,
    parameter integer EGA_W     = 7,
    parameter integer EGS       = 4,
    parameter integer ROB_W     = 3,
    parameter integer UNIT_W    = 3,
    parameter integer DEPTH     = 5,
    parameter integer NSRC      = NRD + 2 * NWR,  // array ports, chain registers, early write words
    parameter integer NSLOT     = NUNIT * NRD,
    parameter integer NREG      = NEG / EGS,
    parameter integer ROB_DEPTH = 1 << ROB_W,
    parameter integer COUNT_W   = 2,              // pending-write count and generation count
    parameter integer ROW_W     = NREG * COUNT_W  // one generation-table entry
) (
    input wire clk_i,
    input wire rst_ni,
    // requests
    input wire [NUNIT-1:0] req_valid_i,
    input wire [NUNIT*NRD-1:0] req_rd_en_i,
    input wire [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i,
    input wire [NUNIT*NRD-1:0] req_rd_chk_i,
    input wire [NUNIT-1:0] req_wr_en_i,
    input wire [NUNIT*EGA_W-1:0] req_wr_addr_i,
    input wire [NUNIT*ROB_W-1:0] req_rob_i,
    input wire [NUNIT-1:0] req_first_i,
    input wire [NUNIT-1:0] req_wr_ok_i,  // the write passes the unit's WAR records
    // The units still drive their producer fields, but the grant order now
    // comes from ds_prod at dispatch, so they are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUNIT*NUNIT-1:0] req_prod_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUNIT-1:0] ds_valid_i,
    input wire [NUNIT-1:0] ds_prod_i,
    output reg [NUNIT-1:0] gnt_o,
    input wire gnt_hold_i,
    input wire clear_busy_i,
    input wire [ROB_W-1:0] rob_head_i,
    input wire [NEG*COUNT_W-1:0] sb_pend_i,  // stored counts, without this cycle's updates
    input wire [ROB_DEPTH*ROW_W-1:0] iss_own_i,  // generation table, entry-major
    input wire [`RGV_UL_W-1:0] ul_used_i,  // undo-log entries in use, registered
    // replay and flush
    input wire [NUNIT-1:0] kill_i,
    input wire [NUNIT-1:0] drain_i,  // drop every later write of the unit
    input wire squash_i,
    input wire flush_i,
    output wire busy_o,  // a live reservation remains
    // read stage selects
    output wire [NRD-1:0] rd_valid_o,
    output wire [NRD*NEG-1:0] rd_sel_o,
    output wire [NRD*EGA_W-1:0] rd_addr_o,
    output wire [NSLOT-1:0] rd_chk_o,  // the slot's read is judged by the guard vote
    output wire [NSLOT*COUNT_W-1:0] rd_own_o,  // generation count used at the grant
    output wire [NSLOT-1:0] rd_early_o,  // early chain from the write of this cycle
    output wire [NSLOT*NSRC-1:0] opd_src_o,  // one-hot: array ports, chain registers, early words
    // reservations falling due in this cycle and in the next
    output wire [NWR-1:0] due_valid_o,
    output wire [NWR*UNIT_W-1:0] due_unit_o,
    output wire [NWR*EGA_W-1:0] due_addr_o,
    output wire [NWR*ROB_W-1:0] due_rob_o,
    input wire [NWR-1:0] due_bad_i,  // the due write's old word is uncorrectable
    output wire [NWR-1:0] next_valid_o,
    output wire [NWR*EGA_W-1:0] next_addr_o
);

  `include "rgv_defines.vh"

  localparam integer LOG_W = RGV_UL_W;
  localparam integer NLAT = DEPTH + 1;
  localparam integer READS_W = NRD + 1;  // thermometer, bit k: at least k reads
  localparam integer WRITES_W = NWR + 1;  // thermometer, bit k: at least k writes or free ports
  localparam integer CREDIT_W = NUNIT + 1;  // thermometer, bit k: at least k log entries
  localparam integer LIMIT_W = LOG_W + 2;  // two's complement
  localparam integer REG_W = EGA_W - $clog2(EGS);
  localparam integer GRANT_AGE = 8;  // refused ready cycles before a request is urgent
  localparam integer AGE_W = $clog2(GRANT_AGE + 1);
  localparam [AGE_W-1:0] AGE_LAST = GRANT_AGE[AGE_W-1:0] - 1'b1;

  function automatic integer unit_latency;
    input integer unit;
    begin
      if (unit == RGV_UNIT_MUL) unit_latency = RGV_LAT_MUL;
      else if (unit == RGV_UNIT_RDP) unit_latency = RGV_LAT_RDP;
      else if (unit == RGV_UNIT_LSU) unit_latency = RGV_LAT_LSU;
      else unit_latency = RGV_LAT_ALU;
    end
  endfunction

  // RESERVATIONS
  wire [NWR*DEPTH-1:0] res_valid;
  wire [NWR*DEPTH*EGA_W-1:0] res_addr;
  wire [NUNIT*LIMIT_W-1:0] log_limit;
  reg [NUNIT-1:0] new_write;
  reg [NUNIT*NWR-1:0] unit_wport;  // one-hot write port of a granted write
  wire [CREDIT_W-1:0] credits_taken;  // thermometer: credits this cycle's grants took

  rgv_vrf_resv #(
      .NUNIT (NUNIT),
      .NWR   (NWR),
      .EGA_W (EGA_W),
      .ROB_W (ROB_W),
      .UNIT_W(UNIT_W),
      .DEPTH (DEPTH),
      .NEW_W (CREDIT_W)
  ) u_resv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .new_write_i (new_write),
      .new_port_i  (unit_wport),
      .new_addr_i  (req_wr_addr_i),
      .new_rob_i   (req_rob_i),
      .new_logged_i(credits_taken),
      .rob_head_i  (rob_head_i),
      .kill_i      (kill_i),
      .drain_i     (drain_i),
      .squash_i    (squash_i),
      .flush_i     (flush_i),
      .busy_o      (busy_o),
      .res_valid_o (res_valid),
      .res_addr_o  (res_addr),
      .log_limit_o (log_limit),
      .due_valid_o (due_valid_o),
      .due_unit_o  (due_unit_o),
      .due_addr_o  (due_addr_o),
      .due_rob_o   (due_rob_o),
      .next_valid_o(next_valid_o),
      .next_addr_o (next_addr_o)
  );

  // GENERATION ROWS
  // Each unit's entry of the generation table, selected by its request's ROB
  // index. A first micro-op has no entry yet and uses 0.
  reg [NUNIT*ROW_W-1:0] own_row;
  integer row_unit;

  always @* begin
    for (row_unit = 0; row_unit < NUNIT; row_unit = row_unit + 1) begin
      own_row[row_unit*ROW_W+:ROW_W] = req_first_i[row_unit] ? {ROW_W{1'b0}}
          : iss_own_i[req_rob_i[row_unit*ROB_W+:ROB_W]*ROW_W+:ROW_W];
    end
  end

  // SLOT LOOKUPS
  // A read stalls while a write to its EG is reserved two or more cycles
  // ahead. A checked read of EG x by instruction e also needs every older
  // writer to have written x: sb_pend[x] at most own[e], or exactly one more
  // with that writer's made write falling due now (read from the chain
  // register) or reserved for the next cycle (the early chain, which takes
  // the port's merged word in RD). A due write whose old word is
  // uncorrectable may be suppressed, so it makes nothing ready. A write
  // reserved for the next cycle holds every other read for a cycle.
  wire [NWR-1:0] due_made = due_valid_o & ~due_bad_i;

  reg [NSLOT-1:0] slot_chain;
  reg [NSLOT*NWR-1:0] slot_chain_port;
  reg [NSLOT-1:0] slot_early;
  reg [NSLOT*NWR-1:0] slot_early_port;
  reg [NSLOT-1:0] slot_array;
  reg [NSLOT-1:0] slot_ok;
  reg [NSLOT*COUNT_W-1:0] slot_own;
  reg [EGA_W-1:0] slot_addr;
  reg [REG_W-1:0] slot_reg;
  reg [ROW_W-1:0] slot_row;
  reg [COUNT_W-1:0] slot_pend;
  reg [COUNT_W-1:0] slot_gen;
  reg slot_passes;
  reg slot_one_short;
  reg port_hit;
  reg slot_hit;
  reg slot_next;
  reg slot_later;
  reg slot_due_ready;
  integer lookup_slot;
  integer lookup_port;
  integer lookup_entry;

  always @* begin
    slot_chain = {NSLOT{1'b0}};
    slot_chain_port = {NSLOT * NWR{1'b0}};
    slot_early = {NSLOT{1'b0}};
    slot_early_port = {NSLOT * NWR{1'b0}};
    slot_array = {NSLOT{1'b0}};
    slot_ok = {NSLOT{1'b0}};
    slot_own = {NSLOT * COUNT_W{1'b0}};
    for (lookup_slot = 0; lookup_slot < NSLOT; lookup_slot = lookup_slot + 1) begin
      slot_addr = req_rd_addr_i[lookup_slot*EGA_W+:EGA_W];
      slot_reg = slot_addr[EGA_W-1-:REG_W];
      slot_row = own_row[(lookup_slot/NRD)*ROW_W+:ROW_W];
      slot_gen = slot_row[slot_reg*COUNT_W+:COUNT_W];
      slot_own[lookup_slot*COUNT_W+:COUNT_W] = slot_gen;
      slot_pend = sb_pend_i[slot_addr*COUNT_W+:COUNT_W];
      slot_passes = slot_pend <= slot_gen;
      slot_one_short = {1'b0, slot_pend} == {1'b0, slot_gen} + 1'b1;

      slot_hit = 1'b0;
      slot_due_ready = 1'b0;
      for (lookup_port = 0; lookup_port < NWR; lookup_port = lookup_port + 1) begin
        port_hit = due_valid_o[lookup_port] && due_addr_o[lookup_port*EGA_W+:EGA_W] == slot_addr;
        slot_chain_port[lookup_slot*NWR+lookup_port] = port_hit && !slot_hit;
        slot_hit = slot_hit || port_hit;
        slot_due_ready = slot_due_ready || (port_hit && due_made[lookup_port]);
      end
      slot_next = 1'b0;
      for (lookup_port = 0; lookup_port < NWR; lookup_port = lookup_port + 1) begin
        port_hit = next_valid_o[lookup_port] && next_addr_o[lookup_port*EGA_W+:EGA_W] == slot_addr;
        slot_early_port[lookup_slot*NWR+lookup_port] = port_hit && !slot_next;
        slot_next = slot_next || port_hit;
      end
      slot_later = 1'b0;
      for (lookup_port = 0; lookup_port < NWR; lookup_port = lookup_port + 1) begin
        for (lookup_entry = 2; lookup_entry < DEPTH; lookup_entry = lookup_entry + 1) begin
          if (res_valid[lookup_port*DEPTH+lookup_entry]
              && res_addr[(lookup_port*DEPTH+lookup_entry)*EGA_W+:EGA_W] == slot_addr)
            slot_later = 1'b1;
        end
      end

      slot_early[lookup_slot] = req_rd_en_i[lookup_slot] && slot_next;
      slot_chain[lookup_slot] = req_rd_en_i[lookup_slot] && !slot_next && slot_hit;
      slot_array[lookup_slot] = req_rd_en_i[lookup_slot] && !slot_next && !slot_hit;
      if (!req_rd_en_i[lookup_slot]) slot_ok[lookup_slot] = 1'b1;
      else if (slot_later) slot_ok[lookup_slot] = 1'b0;
      else if (slot_next) slot_ok[lookup_slot] = req_rd_chk_i[lookup_slot] && slot_one_short;
      else
        slot_ok[lookup_slot] = !req_rd_chk_i[lookup_slot] || slot_passes
            || (slot_one_short && slot_due_ready);
    end
  end

  // WRITE GATE
  // A write of EG x by instruction e waits until every older writer has
  // written x or writes it now: sb_pend[x] at most own[e], or exactly one
  // more with a made write due at x or a write to x reserved for the next
  // cycle. The unit's WAR records arrive as gr_wr_ok.
  reg [NUNIT-1:0] write_ok;
  reg [EGA_W-1:0] write_addr;
  reg [REG_W-1:0] write_reg;
  reg [ROW_W-1:0] write_row;
  reg [COUNT_W-1:0] write_pend;
  reg [COUNT_W-1:0] write_gen;
  reg write_older_now;
  integer gate_unit;
  integer gate_port;

  always @* begin
    for (gate_unit = 0; gate_unit < NUNIT; gate_unit = gate_unit + 1) begin
      write_addr = req_wr_addr_i[gate_unit*EGA_W+:EGA_W];
      write_reg = write_addr[EGA_W-1-:REG_W];
      write_row = own_row[gate_unit*ROW_W+:ROW_W];
      write_gen = write_row[write_reg*COUNT_W+:COUNT_W];
      write_pend = sb_pend_i[write_addr*COUNT_W+:COUNT_W];
      write_older_now = 1'b0;
      for (gate_port = 0; gate_port < NWR; gate_port = gate_port + 1) begin
        if ((due_made[gate_port] && due_addr_o[gate_port*EGA_W+:EGA_W] == write_addr)
            || (next_valid_o[gate_port] && next_addr_o[gate_port*EGA_W+:EGA_W] == write_addr))
          write_older_now = 1'b1;
      end
      write_ok[gate_unit] = !req_wr_en_i[gate_unit] || (req_wr_ok_i[gate_unit]
          && (write_pend <= write_gen
              || ({1'b0, write_pend} == {1'b0, write_gen} + 1'b1 && write_older_now)));
    end
  end

  // UNDO-LOG CREDITS
  // Credit k is left while the registered occupancy is within limit k, which
  // already holds the reservations still to land.
  reg [CREDIT_W-1:0] log_credits;
  reg [LIMIT_W-1:0] credit_limit;
  integer credit_bit;

  always @* begin
    log_credits[0] = 1'b1;
    for (credit_bit = 1; credit_bit < CREDIT_W; credit_bit = credit_bit + 1) begin
      credit_limit = log_limit[(credit_bit-1)*LIMIT_W+:LIMIT_W];
      log_credits[credit_bit] = !credit_limit[LIMIT_W-1] && {2'b00, ul_used_i} <= credit_limit;
    end
  end

  // UNIT SUMMARY
  wire grant_allowed = !gnt_hold_i && !clear_busy_i;
  reg [NUNIT-1:0] log_write;  // the micro-op writes for an instruction other than the oldest
  reg [NUNIT-1:0] unit_ok;
  reg [NUNIT-1:0] first_ok;  // before the dispatch decision
  reg [NUNIT-1:0] unit_chain;
  reg [NUNIT*NLAT-1:0] unit_write;
  reg reads_ready;
  integer summary_unit;

  always @* begin
    unit_write = {NUNIT * NLAT{1'b0}};
    for (summary_unit = 0; summary_unit < NUNIT; summary_unit = summary_unit + 1) begin
      log_write[summary_unit] = req_wr_en_i[summary_unit]
          && req_rob_i[summary_unit*ROB_W+:ROB_W] != rob_head_i;
      unit_write[summary_unit*NLAT+unit_latency(summary_unit)] = req_wr_en_i[summary_unit];
      reads_ready = grant_allowed && req_valid_i[summary_unit] && (&slot_ok[summary_unit*NRD+:NRD])
          && write_ok[summary_unit];
      unit_ok[summary_unit] = reads_ready && !req_first_i[summary_unit];
      first_ok[summary_unit] = reads_ready && req_first_i[summary_unit];
      unit_chain[summary_unit] = |slot_chain[summary_unit*NRD+:NRD];
    end
  end

  // GRANT ORDER
  // Bit v*NUNIT+u is set when unit v stands above unit u. At dispatch the
  // receiving unit goes directly above its highest-placed producer, that is
  // above every unit at or below some producer, or to the bottom.
  reg [NUNIT*NUNIT-1:0] order_q;
  reg [NUNIT*NUNIT-1:0] order_d;
  reg placed_above;
  integer place_unit;
  integer place_other;
  integer place_prod;

  always @* begin
    order_d = order_q;
    placed_above = 1'b0;
    for (place_unit = 0; place_unit < NUNIT; place_unit = place_unit + 1) begin
      if (ds_valid_i[place_unit]) begin
        for (place_other = 0; place_other < NUNIT; place_other = place_other + 1) begin
          if (place_other != place_unit) begin
            placed_above = 1'b0;
            for (place_prod = 0; place_prod < NUNIT; place_prod = place_prod + 1) begin
              if (place_prod != place_unit && ds_prod_i[place_prod]
                  && (place_prod == place_other || order_q[place_prod*NUNIT+place_other]))
                placed_above = 1'b1;
            end
            order_d[place_unit*NUNIT+place_other] = placed_above;
            order_d[place_other*NUNIT+place_unit] = !placed_above;
          end
        end
      end
    end
  end

  // SERVICE ORDER
  // Urgent units go first, in the order they became urgent. Then chain
  // readers, since a chain register holds its value for one cycle only, then
  // the registered order. The urgent order is registered and meets the chain
  // bits in the same AND-OR as the registered order.
  reg [NUNIT*NUNIT-1:0] lead_q;  // bit v*NUNIT+u: urgent unit v is served before unit u
  reg [NUNIT*NUNIT-1:0] ahead;  // bit v*NUNIT+u: unit v is served before unit u
  integer ahead_unit;
  integer ahead_other;

  always @* begin
    for (ahead_other = 0; ahead_other < NUNIT; ahead_other = ahead_other + 1) begin
      for (ahead_unit = 0; ahead_unit < NUNIT; ahead_unit = ahead_unit + 1) begin
        ahead[ahead_other*NUNIT+ahead_unit] = ahead_other != ahead_unit
            && (lead_q[ahead_other*NUNIT+ahead_unit]
                || (!lead_q[ahead_unit*NUNIT+ahead_other]
                    && ((unit_chain[ahead_other] && !unit_chain[ahead_unit])
                        || (unit_chain[ahead_other] == unit_chain[ahead_unit]
                            && order_q[ahead_other*NUNIT+ahead_unit]))));
      end
    end
  end

  // FREE WRITE PORTS AT EACH LATENCY
  // The k-th write granted at one latency takes the k-th lowest free port.
  reg [NLAT*NWR-1:0] port_free;
  reg [NLAT*WRITES_W-1:0] free_count;
  reg [NLAT*NWR*NWR-1:0] nth_free;  // bit (l*NWR+k)*NWR+p: port p is the k-th free one
  reg [WRITES_W-1:0] free_below;
  integer free_lat;
  integer free_port;
  integer free_bit;

  always @* begin
    port_free  = {NLAT * NWR{1'b0}};
    free_count = {NLAT * WRITES_W{1'b0}};
    nth_free   = {NLAT * NWR * NWR{1'b0}};
    for (free_lat = 0; free_lat < NLAT; free_lat = free_lat + 1) begin
      free_below = {{(WRITES_W - 1) {1'b0}}, 1'b1};
      for (free_port = 0; free_port < NWR; free_port = free_port + 1) begin
        if (free_lat >= DEPTH) port_free[free_lat*NWR+free_port] = 1'b1;
        else port_free[free_lat*NWR+free_port] = !res_valid[free_port*DEPTH+free_lat];
        for (free_bit = 0; free_bit < NWR; free_bit = free_bit + 1) begin
          nth_free[(free_lat*NWR+free_bit)*NWR+free_port] = port_free[free_lat*NWR+free_port]
              && free_below[free_bit] && !free_below[free_bit+1];
        end
        for (free_bit = NWR; free_bit > 0; free_bit = free_bit - 1) begin
          free_below[free_bit] = free_below[free_bit]
              || (free_below[free_bit-1] && port_free[free_lat*NWR+free_port]);
        end
      end
      free_count[free_lat*WRITES_W+:WRITES_W] = free_below;
    end
  end

  // GRANT DECISION
  wire [NUNIT-1:0] ranked_gnt;
  wire [NUNIT-1:0] first_gnt;
  wire [NSLOT*READS_W-1:0] slot_ports;  // thermometer: read port of an array slot
  wire [NUNIT*WRITES_W-1:0] unit_writes;  // writes at its latency granted before it

  rgv_vrf_grant #(
      .NUNIT(NUNIT),
      .NRD  (NRD),
      .NWR  (NWR),
      .DEPTH(DEPTH)
  ) u_grant (
      .unit_ok_i      (unit_ok),
      .ahead_i        (ahead),
      .first_i        (req_first_i),
      .first_ok_i     (first_ok),
      .ds_valid_i     (ds_valid_i),
      .slot_array_i   (slot_array),
      .unit_write_i   (unit_write),
      .unit_log_i     (log_write),
      .free_count_i   (free_count),
      .log_credits_i  (log_credits),
      .gnt_o          (ranked_gnt),
      .first_gnt_o    (first_gnt),
      .slot_port_o    (slot_ports),
      .unit_writes_o  (unit_writes),
      .credits_taken_o(credits_taken)
  );

  // PORTS BY UNIT
  reg [WRITES_W-1:0] writes_ahead;
  integer back_unit;
  integer back_bit;

  always @* begin
    unit_wport = {NUNIT * NWR{1'b0}};
    for (back_unit = 0; back_unit < NUNIT; back_unit = back_unit + 1) begin
      gnt_o[back_unit] = ranked_gnt[back_unit] || first_gnt[back_unit];
      writes_ahead = unit_writes[back_unit*WRITES_W+:WRITES_W];
      for (back_bit = 0; back_bit < NWR; back_bit = back_bit + 1) begin
        if (writes_ahead[back_bit] && !writes_ahead[back_bit+1]) begin
          unit_wport[back_unit*NWR+:NWR] = unit_wport[back_unit*NWR+:NWR] |
              nth_free[(unit_latency(back_unit)*NWR+back_bit)*NWR+:NWR];
        end
      end
      new_write[back_unit] = gnt_o[back_unit] && req_wr_en_i[back_unit];
    end
  end

  // AGE RULE
  // A ranked request that was ready and refused in GRANT_AGE cycles since
  // its unit's last grant becomes urgent. A unit stays urgent until it is
  // granted or drops the request, and one that becomes urgent goes behind
  // every unit already urgent, so no urgent unit is passed twice by another.
  reg [NUNIT*AGE_W-1:0] age_q;
  reg [NUNIT*AGE_W-1:0] age_d;
  reg [NUNIT-1:0] urgent_q;
  reg [NUNIT-1:0] urgent_stay;
  reg [NUNIT-1:0] urgent_new;
  reg [NUNIT-1:0] urgent_d;
  reg [NUNIT*NUNIT-1:0] lead_d;
  reg age_restart;
  integer age_unit;
  integer age_other;

  always @* begin
    for (age_unit = 0; age_unit < NUNIT; age_unit = age_unit + 1) begin
      age_restart = gnt_o[age_unit] || !req_valid_i[age_unit] || req_first_i[age_unit];
      age_d[age_unit*AGE_W+:AGE_W] = age_q[age_unit*AGE_W+:AGE_W];
      if (age_restart) age_d[age_unit*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      else if (unit_ok[age_unit] && !urgent_q[age_unit])
        age_d[age_unit*AGE_W+:AGE_W] = age_q[age_unit*AGE_W+:AGE_W] + 1'b1;
      urgent_stay[age_unit] = urgent_q[age_unit] && !age_restart;
      urgent_new[age_unit] = !urgent_q[age_unit] && !age_restart && unit_ok[age_unit]
          && age_q[age_unit*AGE_W+:AGE_W] == AGE_LAST;
      urgent_d[age_unit] = urgent_stay[age_unit] || urgent_new[age_unit];
    end
    for (age_unit = 0; age_unit < NUNIT; age_unit = age_unit + 1) begin
      for (age_other = 0; age_other < NUNIT; age_other = age_other + 1) begin
        lead_d[age_unit*NUNIT+age_other] = age_unit != age_other && urgent_d[age_unit]
            && (!urgent_d[age_other]
                || (urgent_stay[age_unit] && urgent_stay[age_other]
                    && lead_q[age_unit*NUNIT+age_other])
                || (urgent_stay[age_unit] && urgent_new[age_other])
                || (urgent_new[age_unit] && urgent_new[age_other]
                    && order_q[age_unit*NUNIT+age_other]));
      end
    end
  end

  // CHECKS PASSED TO THE READ STAGE
  // Every checked read served from the array or by the early chain goes to
  // the guard vote in RD with the generation count it was granted on.
  reg [NSLOT-1:0] rd_chk_d;
  reg [NSLOT*COUNT_W-1:0] rd_own_d;
  reg [NSLOT-1:0] rd_early_d;
  integer judge_slot;

  always @* begin
    for (judge_slot = 0; judge_slot < NSLOT; judge_slot = judge_slot + 1) begin
      rd_chk_d[judge_slot] = gnt_o[judge_slot/NRD] && req_rd_chk_i[judge_slot]
          && (slot_array[judge_slot] || slot_early[judge_slot]);
      rd_early_d[judge_slot] = gnt_o[judge_slot/NRD] && slot_early[judge_slot];
    end
    rd_own_d = slot_own;
  end

  // READ PORT AND OPERAND SOURCE ASSIGNMENT
  // At most one slot takes a port, so the port fields are an AND-OR of the
  // slots rather than a priority mux.
  reg [NRD-1:0] rd_valid_d;
  reg [NRD*EGA_W-1:0] rd_addr_d;
  reg [NSLOT*NSRC-1:0] opd_src_d;
  reg [READS_W-1:0] slot_port;
  reg [NRD-1:0] slot_onehot;
  integer assign_unit;
  integer assign_slot;
  integer assign_port;

  always @* begin
    rd_valid_d = {NRD{1'b0}};
    rd_addr_d  = {NRD * EGA_W{1'b0}};
    opd_src_d  = {NSLOT * NSRC{1'b0}};
    for (assign_unit = 0; assign_unit < NUNIT; assign_unit = assign_unit + 1) begin
      for (assign_slot = 0; assign_slot < NRD; assign_slot = assign_slot + 1) begin
        slot_port = slot_ports[(assign_unit*NRD+assign_slot)*READS_W+:READS_W];
        for (assign_port = 0; assign_port < NRD; assign_port = assign_port + 1) begin
          slot_onehot[assign_port] = gnt_o[assign_unit] && slot_array[assign_unit*NRD+assign_slot]
          && slot_port[assign_port] && !slot_port[assign_port+1];
          rd_valid_d[assign_port] = rd_valid_d[assign_port] || slot_onehot[assign_port];
          rd_addr_d[assign_port*EGA_W+:EGA_W] = rd_addr_d[assign_port*EGA_W+:EGA_W]
              | ({EGA_W{slot_onehot[assign_port]}}
                 & req_rd_addr_i[(assign_unit*NRD+assign_slot)*EGA_W+:EGA_W]);
        end
        opd_src_d[(assign_unit*NRD+assign_slot)*NSRC+:NSRC] = {
          slot_early_port[(assign_unit*NRD+assign_slot)*NWR+:NWR]
              & {NWR{gnt_o[assign_unit] && slot_early[assign_unit*NRD+assign_slot]}},
          slot_chain_port[(assign_unit*NRD+assign_slot)*NWR+:NWR]
              & {NWR{gnt_o[assign_unit] && slot_chain[assign_unit*NRD+assign_slot]}},
          slot_onehot
        };
      end
    end
  end

  // ONE-HOT READ SELECTS
  // Decoded from every slot's own address, so the grant reaches a select
  // through one AND-OR instead of an address mux and a decoder.
  wire [  NRD*NEG-1:0] rd_sel_d;
  wire [NRD*NSLOT-1:0] port_slots;  // bit p*NSLOT+s: slot s reads through port p

  genvar sel_port;
  genvar sel_slot;
  genvar sel_address;
  generate
    for (sel_port = 0; sel_port < NRD; sel_port = sel_port + 1) begin : g_port_slots
      for (sel_slot = 0; sel_slot < NSLOT; sel_slot = sel_slot + 1) begin : g_slot
        assign port_slots[sel_port*NSLOT+sel_slot] = opd_src_d[sel_slot*NSRC+sel_port];
      end
    end
    for (sel_address = 0; sel_address < NEG; sel_address = sel_address + 1) begin : g_sel
      localparam [EGA_W-1:0] ADDRESS = sel_address;
      wire [NSLOT-1:0] slot_at;
      for (sel_slot = 0; sel_slot < NSLOT; sel_slot = sel_slot + 1) begin : g_slot
        assign slot_at[sel_slot] = req_rd_addr_i[sel_slot*EGA_W+:EGA_W] == ADDRESS;
      end
      for (sel_port = 0; sel_port < NRD; sel_port = sel_port + 1) begin : g_port
        assign rd_sel_d[sel_port*NEG+sel_address] = |(port_slots[sel_port*NSLOT+:NSLOT] & slot_at);
      end
    end
  endgenerate

  // STATE
  reg [NRD-1:0] rd_valid_q;
  reg [NRD*NEG-1:0] rd_sel_q;
  reg [NRD*EGA_W-1:0] rd_addr_q;
  reg [NSLOT-1:0] rd_chk_q;
  reg [NSLOT*COUNT_W-1:0] rd_own_q;
  reg [NSLOT-1:0] rd_early_q;
  reg [NSLOT*NSRC-1:0] opd_src_q;

  integer reset_unit;
  integer reset_other;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (reset_unit = 0; reset_unit < NUNIT; reset_unit = reset_unit + 1) begin
        for (reset_other = 0; reset_other < NUNIT; reset_other = reset_other + 1) begin
          order_q[reset_unit*NUNIT+reset_other] <= reset_unit < reset_other;
        end
      end
      age_q      <= {NUNIT * AGE_W{1'b0}};
      urgent_q   <= {NUNIT{1'b0}};
      lead_q     <= {NUNIT * NUNIT{1'b0}};
      rd_valid_q <= {NRD{1'b0}};
      rd_sel_q   <= {NRD * NEG{1'b0}};
      rd_addr_q  <= {NRD * EGA_W{1'b0}};
      rd_chk_q   <= {NSLOT{1'b0}};
      rd_own_q   <= {NSLOT * COUNT_W{1'b0}};
      rd_early_q <= {NSLOT{1'b0}};
      opd_src_q  <= {NSLOT * NSRC{1'b0}};
    end else begin
      order_q <= order_d;
      age_q <= age_d;
      urgent_q <= urgent_d;
      lead_q <= lead_d;
      rd_valid_q <= rd_valid_d;
      rd_sel_q <= rd_sel_d;
      rd_addr_q <= rd_addr_d;
      rd_chk_q <= rd_chk_d;
      rd_own_q <= rd_own_d;
      rd_early_q <= rd_early_d;
      opd_src_q <= opd_src_d;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_sel_o   = rd_sel_q;
  assign rd_addr_o  = rd_addr_q;
  assign rd_chk_o   = rd_chk_q;
  assign rd_own_o   = rd_own_q;
  assign rd_early_o = rd_early_q;
  assign opd_src_o  = opd_src_q;

endmodule
