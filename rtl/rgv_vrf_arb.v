// Register-file port arbiter: grants whole micro-ops and keeps the write-port reservations.
module rgv_vrf_arb #(
    parameter integer NUNIT  = 5,
    parameter integer NRD    = 3,
    parameter integer NWR    = 2,
    parameter integer NEG    = 128,
    parameter integer EGA_W  = 7,
    parameter integer ROB_W  = 3,
    parameter integer UNIT_W = 3,
    parameter integer DEPTH  = 5
) (
    clk_i,
    rst_ni,
    req_valid_i,
    req_rd_en_i,
    req_rd_addr_i,
    req_rd_chk_i,
    req_wr_en_i,
    req_wr_addr_i,
    req_rob_i,
    req_prod_i,
    gnt_o,
    gnt_hold_i,
    clear_busy_i,
    rob_head_i,
    sb_ready_i,
    ul_used_i,
    kill_i,
    drain_i,
    squash_i,
    flush_i,
    busy_o,
    rd_valid_o,
    rd_sel_o,
    rd_addr_o,
    rd_chk_o,
    opd_src_o,
    due_valid_o,
    due_unit_o,
    due_addr_o,
    due_rob_o,
    next_valid_o,
    next_addr_o
);

  `include "rgv_defines.vh"

  localparam integer LOG_DEPTH = RGV_UL_DEPTH;  // undo-log entries
  localparam integer LOG_W = RGV_UL_W;
  localparam integer NSRC = NRD + NWR;
  localparam integer NSLOT = NUNIT * NRD;
  localparam integer NLAT = DEPTH + 1;
  localparam integer READS_W = NRD + 1;  // thermometer, bit k: at least k reads
  localparam integer WRITES_W = NWR + 1;  // thermometer, bit k: at least k writes or free ports
  localparam integer RANK_W = NUNIT + 1;  // thermometer, bit k: at least k units ahead
  localparam integer CREDIT_W = NUNIT + 1;  // thermometer, bit k: at least k log entries
  localparam integer RESV_W = $clog2(NWR * DEPTH + 1);
  localparam integer TAKEN_W = LOG_W + 1;

  input wire clk_i;
  input wire rst_ni;

  // requests
  input wire [NUNIT-1:0] req_valid_i;
  input wire [NUNIT*NRD-1:0] req_rd_en_i;
  input wire [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i;
  input wire [NUNIT*NRD-1:0] req_rd_chk_i;
  input wire [NUNIT-1:0] req_wr_en_i;
  input wire [NUNIT*EGA_W-1:0] req_wr_addr_i;
  input wire [NUNIT*ROB_W-1:0] req_rob_i;
  input wire [NUNIT*NUNIT-1:0] req_prod_i;
  output reg [NUNIT-1:0] gnt_o;
  input wire gnt_hold_i;
  input wire clear_busy_i;
  input wire [ROB_W-1:0] rob_head_i;
  input wire [NEG-1:0] sb_ready_i;
  input wire [LOG_W-1:0] ul_used_i;  // undo-log entries in use, registered

  // replay and flush
  input wire [NUNIT-1:0] kill_i;
  input wire [NUNIT-1:0] drain_i;  // drop every later write of the unit
  input wire squash_i;
  input wire flush_i;
  output wire busy_o;  // a live reservation remains

  // read stage selects
  output wire [NRD-1:0] rd_valid_o;
  output wire [NRD*NEG-1:0] rd_sel_o;
  output wire [NRD*EGA_W-1:0] rd_addr_o;
  output wire [NRD-1:0] rd_chk_o;
  output wire [NUNIT*NRD*(NRD+NWR)-1:0] opd_src_o;  // one-hot: array ports, then chain registers

  // reservations falling due in this cycle and in the next
  output wire [NWR-1:0] due_valid_o;
  output wire [NWR*UNIT_W-1:0] due_unit_o;
  output wire [NWR*EGA_W-1:0] due_addr_o;
  output wire [NWR*ROB_W-1:0] due_rob_o;
  output wire [NWR-1:0] next_valid_o;
  output wire [NWR*EGA_W-1:0] next_addr_o;

  function automatic integer unit_latency;
    input integer unit;
    begin
      if (unit == RGV_UNIT_MUL) unit_latency = RGV_LAT_MUL;
      else if (unit == RGV_UNIT_RDP) unit_latency = RGV_LAT_RDP;
      else if (unit == RGV_UNIT_LSU) unit_latency = RGV_LAT_LSU;
      else unit_latency = RGV_LAT_ALU;
    end
  endfunction

  // RESERVATION STATE
  // Beside the shift registers, a per-EG vector of the writes reserved for a
  // later cycle is kept from the next state, so a read looks it up like the
  // ready bits. The writes due in this cycle are only two, and comparing
  // against them is shallower than selecting from a vector.
  reg [NWR*DEPTH-1:0] res_valid_q;
  reg [NWR*DEPTH*UNIT_W-1:0] res_unit_q;
  reg [NWR*DEPTH*EGA_W-1:0] res_addr_q;
  reg [NWR*DEPTH*ROB_W-1:0] res_rob_q;
  reg [NEG-1:0] later_q;

  // CANCELLED RESERVATIONS
  // A killed micro-op was granted two cycles ago and a squashed one in the
  // last cycle, so each sits at a fixed entry given by its unit's latency.
  // Entry 0 is never cancelled, because every latency is at least three.
  // A drained unit loses every later write.
  reg [NWR*DEPTH-1:0] res_live;
  reg cancel;
  integer cancel_port;
  integer cancel_entry;
  integer cancel_unit;

  always @* begin
    for (cancel_port = 0; cancel_port < NWR; cancel_port = cancel_port + 1) begin
      for (cancel_entry = 0; cancel_entry < DEPTH; cancel_entry = cancel_entry + 1) begin
        cancel = flush_i && cancel_entry > 0;
        for (cancel_unit = 0; cancel_unit < NUNIT; cancel_unit = cancel_unit + 1) begin
          if (res_unit_q[(cancel_port*DEPTH+cancel_entry)*UNIT_W+:UNIT_W]
              == cancel_unit[UNIT_W-1:0]) begin
            if (kill_i[cancel_unit] && cancel_entry == unit_latency(cancel_unit) - 2) cancel = 1'b1;
            if (drain_i[cancel_unit] && cancel_entry > 0) cancel = 1'b1;
            if (squash_i && cancel_entry == unit_latency(cancel_unit) - 1) cancel = 1'b1;
          end
        end
        res_live[cancel_port*DEPTH+cancel_entry] = res_valid_q[cancel_port*DEPTH+cancel_entry]
            && !cancel;
      end
    end
  end

  assign busy_o = |res_live;

  // SLOT LOOKUPS
  // A read is served by a chain register when a port writes its EG in this
  // cycle, and stalls while a write to it is reserved for a later cycle. A
  // checked read needs its writer's own write: the chain register of a port
  // that writes this EG for an older writer of the same unit does not count,
  // and sb_ready_i already holds this cycle's tagged writes.
  reg [NSLOT-1:0] slot_chain;
  reg [NSLOT*NWR-1:0] slot_chain_port;
  reg [NSLOT-1:0] slot_array;
  reg [NSLOT-1:0] slot_ok;
  reg [EGA_W-1:0] slot_addr;
  reg port_hit;
  reg slot_hit;
  integer lookup_slot;
  integer lookup_port;

  always @* begin
    slot_chain = {NSLOT{1'b0}};
    slot_chain_port = {NSLOT * NWR{1'b0}};
    slot_array = {NSLOT{1'b0}};
    slot_ok = {NSLOT{1'b0}};
    for (lookup_slot = 0; lookup_slot < NSLOT; lookup_slot = lookup_slot + 1) begin
      slot_addr = req_rd_addr_i[lookup_slot*EGA_W+:EGA_W];
      slot_hit  = 1'b0;
      for (lookup_port = 0; lookup_port < NWR; lookup_port = lookup_port + 1) begin
        port_hit = res_valid_q[lookup_port*DEPTH]
            && res_addr_q[lookup_port*DEPTH*EGA_W+:EGA_W] == slot_addr;
        slot_chain_port[lookup_slot*NWR+lookup_port] = port_hit && !slot_hit;
        slot_hit = slot_hit || port_hit;
      end
      slot_chain[lookup_slot] = req_rd_en_i[lookup_slot] && slot_hit;
      slot_array[lookup_slot] = req_rd_en_i[lookup_slot] && !slot_hit;
      slot_ok[lookup_slot] = !req_rd_en_i[lookup_slot]
          || (!later_q[slot_addr] && (!req_rd_chk_i[lookup_slot] || sb_ready_i[slot_addr]));
    end
  end

  // UNDO-LOG CREDITS
  // Every write of an instruction other than the oldest takes an undo-log
  // entry when it lands. The entries in use and the reservations still to
  // land are both registered, so the credits left for this cycle's grants are
  // known before the requests settle.
  reg [RESV_W-1:0] log_resv_q;  // reserved writes of instructions other than the oldest
  reg [CREDIT_W-1:0] log_credits;
  reg [TAKEN_W-1:0] log_limit;
  integer credit_bit;

  wire [TAKEN_W-1:0] log_taken = {1'b0, ul_used_i} + {{(TAKEN_W - RESV_W) {1'b0}}, log_resv_q};

  always @* begin
    log_credits[0] = 1'b1;
    for (credit_bit = 1; credit_bit < CREDIT_W; credit_bit = credit_bit + 1) begin
      log_limit = LOG_DEPTH[TAKEN_W-1:0] - credit_bit[TAKEN_W-1:0];
      log_credits[credit_bit] = log_taken <= log_limit;
    end
  end

  // UNIT SUMMARY
  wire grant_allowed = !gnt_hold_i && !clear_busy_i;
  reg [NUNIT-1:0] log_write;  // the micro-op writes for an instruction other than the oldest
  reg [NUNIT-1:0] unit_ok;
  reg [NUNIT-1:0] unit_chain;
  reg [NUNIT*READS_W-1:0] unit_reads;
  reg [READS_W-1:0] reads_count;
  integer summary_unit;
  integer summary_slot;
  integer summary_bit;

  always @* begin
    unit_ok = {NUNIT{1'b0}};
    unit_chain = {NUNIT{1'b0}};
    unit_reads = {NUNIT * READS_W{1'b0}};
    for (summary_unit = 0; summary_unit < NUNIT; summary_unit = summary_unit + 1) begin
      log_write[summary_unit] = req_wr_en_i[summary_unit]
          && req_rob_i[summary_unit*ROB_W+:ROB_W] != rob_head_i;
      unit_ok[summary_unit] = grant_allowed && req_valid_i[summary_unit]
          && (&slot_ok[summary_unit*NRD+:NRD]);
      unit_chain[summary_unit] = |slot_chain[summary_unit*NRD+:NRD];
      reads_count = {{(READS_W - 1) {1'b0}}, 1'b1};
      for (summary_slot = 0; summary_slot < NRD; summary_slot = summary_slot + 1) begin
        for (summary_bit = NRD; summary_bit > 0; summary_bit = summary_bit - 1) begin
          reads_count[summary_bit] = reads_count[summary_bit]
              || (reads_count[summary_bit-1] && slot_array[summary_unit*NRD+summary_slot]);
        end
      end
      unit_reads[summary_unit*READS_W+:READS_W] = reads_count;
    end
  end

  // ORDER FROM THE REQUEST FIELDS
  // Units whose gr_prod names another requesting unit go ahead of the rest.
  // Among them the youngest goes first, because a consumer is younger than
  // its producer and this keeps every consumer ahead of every producer it
  // names. Otherwise the older goes first, and equal keys go by unit index.
  // Age is compared without subtracting the head: an index below the head
  // has wrapped and is younger than every index that has not.
  reg [NUNIT-1:0] catch_up;
  reg [NUNIT-1:0] wrapped;
  reg [NUNIT*NUNIT-1:0] order_ahead;  // bit v*NUNIT+u: unit v before unit u
  reg [ROB_W-1:0] rob_u;
  reg [ROB_W-1:0] rob_v;
  reg older;
  reg younger;
  reg by_age;
  integer order_unit;
  integer order_other;

  always @* begin
    for (order_unit = 0; order_unit < NUNIT; order_unit = order_unit + 1) begin
      catch_up[order_unit] = 1'b0;
      for (order_other = 0; order_other < NUNIT; order_other = order_other + 1) begin
        if (order_other != order_unit && req_prod_i[order_unit*NUNIT+order_other]
            && req_valid_i[order_other])
          catch_up[order_unit] = 1'b1;
      end
      wrapped[order_unit] = req_rob_i[order_unit*ROB_W+:ROB_W] < rob_head_i;
    end

    order_ahead = {NUNIT * NUNIT{1'b0}};
    for (order_unit = 0; order_unit < NUNIT; order_unit = order_unit + 1) begin
      rob_u = req_rob_i[order_unit*ROB_W+:ROB_W];
      for (order_other = 0; order_other < NUNIT; order_other = order_other + 1) begin
        rob_v = req_rob_i[order_other*ROB_W+:ROB_W];
        older = (!wrapped[order_other] && wrapped[order_unit])
            || (wrapped[order_other] == wrapped[order_unit] && rob_v < rob_u);
        younger = (wrapped[order_other] && !wrapped[order_unit])
            || (wrapped[order_other] == wrapped[order_unit] && rob_v > rob_u);
        if (catch_up[order_unit]) by_age = younger || (rob_v == rob_u && order_other < order_unit);
        else by_age = older || (rob_v == rob_u && order_other < order_unit);
        if (order_other != order_unit)
          order_ahead[order_other*NUNIT+order_unit] =
              (catch_up[order_other] && !catch_up[order_unit])
              || (catch_up[order_other] == catch_up[order_unit] && by_age);
      end
    end
  end

  // RANKS
  // Chain readers go first, since a chain register holds its value for one
  // cycle only. The ranks form a permutation, kept one-hot by rank.
  reg [NUNIT*NUNIT-1:0] at_rank;  // bit r*NUNIT+u: unit u holds rank r
  reg [RANK_W-1:0] rank_count;
  reg unit_behind;
  integer rank_unit;
  integer rank_other;
  integer rank_bit;

  always @* begin
    at_rank = {NUNIT * NUNIT{1'b0}};
    rank_count = {RANK_W{1'b0}};
    unit_behind = 1'b0;
    for (rank_unit = 0; rank_unit < NUNIT; rank_unit = rank_unit + 1) begin
      rank_count = {{(RANK_W - 1) {1'b0}}, 1'b1};
      for (rank_other = 0; rank_other < NUNIT; rank_other = rank_other + 1) begin
        if (rank_other != rank_unit) begin
          unit_behind = (unit_chain[rank_other] && !unit_chain[rank_unit])
              || (unit_chain[rank_other] == unit_chain[rank_unit]
                  && order_ahead[rank_other*NUNIT+rank_unit]);
          for (rank_bit = NUNIT; rank_bit > 0; rank_bit = rank_bit - 1) begin
            rank_count[rank_bit] = rank_count[rank_bit] || (rank_count[rank_bit-1] && unit_behind);
          end
        end
      end
      for (rank_bit = 0; rank_bit < NUNIT; rank_bit = rank_bit + 1) begin
        at_rank[rank_bit*NUNIT+rank_unit] = rank_count[rank_bit] && !rank_count[rank_bit+1];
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
        else port_free[free_lat*NWR+free_port] = !res_valid_q[free_port*DEPTH+free_lat];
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

  // GRANTS IN RANK ORDER
  // A micro-op that does not fit takes nothing and lower ranks may still be
  // granted. Read ports and write ports used so far, and the log credits
  // left, are thermometer counts. The oldest instruction needs no credit, so
  // the log can never stop it.
  reg [NUNIT-1:0] rank_gnt;
  reg [NUNIT*READS_W-1:0] rank_base;  // array reads granted to higher ranks
  reg [NUNIT*NLAT*WRITES_W-1:0] rank_writes;  // writes granted to higher ranks, by latency
  reg [READS_W-1:0] reads_used;
  reg [READS_W-1:0] reads_sum;
  reg [NLAT*WRITES_W-1:0] writes_used;
  reg [CREDIT_W-1:0] credits_left;
  reg [CREDIT_W-1:0] credits_taken;  // one bit for each credit this cycle's grants took
  reg [READS_W-1:0] pick_reads;
  reg [NLAT-1:0] pick_write;
  reg pick_log;
  reg pick_ok;
  reg reads_fit;
  reg writes_fit;
  reg log_fit;
  integer chain_rank;
  integer chain_unit;
  integer chain_lat;
  integer chain_bit;
  integer chain_part;

  always @* begin
    rank_gnt = {NUNIT{1'b0}};
    rank_base = {NUNIT * READS_W{1'b0}};
    rank_writes = {NUNIT * NLAT * WRITES_W{1'b0}};
    reads_used = {{(READS_W - 1) {1'b0}}, 1'b1};
    writes_used = {NLAT{{(WRITES_W - 1) {1'b0}}, 1'b1}};
    credits_left = log_credits;
    for (chain_rank = 0; chain_rank < NUNIT; chain_rank = chain_rank + 1) begin
      pick_ok = 1'b0;
      pick_log = 1'b0;
      pick_reads = {READS_W{1'b0}};
      pick_write = {NLAT{1'b0}};
      for (chain_unit = 0; chain_unit < NUNIT; chain_unit = chain_unit + 1) begin
        if (at_rank[chain_rank*NUNIT+chain_unit]) begin
          pick_ok = pick_ok || unit_ok[chain_unit];
          pick_log = pick_log || log_write[chain_unit];
          pick_reads = pick_reads | unit_reads[chain_unit*READS_W+:READS_W];
          pick_write[unit_latency(chain_unit)] = pick_write[unit_latency(chain_unit)] ||
              req_wr_en_i[chain_unit];
        end
      end

      reads_fit = 1'b1;
      for (chain_bit = 1; chain_bit <= NRD; chain_bit = chain_bit + 1) begin
        if (reads_used[chain_bit] && pick_reads[NRD+1-chain_bit]) reads_fit = 1'b0;
      end
      writes_fit = 1'b1;
      for (chain_lat = 0; chain_lat < NLAT; chain_lat = chain_lat + 1) begin
        if (pick_write[chain_lat]
            && !(|(free_count[chain_lat*WRITES_W+1+:NWR] & ~writes_used[chain_lat*WRITES_W+1+:NWR])))
          writes_fit = 1'b0;
      end
      log_fit = !pick_log || credits_left[1];
      rank_gnt[chain_rank] = pick_ok && reads_fit && writes_fit && log_fit;
      rank_base[chain_rank*READS_W+:READS_W] = reads_used;
      rank_writes[chain_rank*NLAT*WRITES_W+:NLAT*WRITES_W] = writes_used;

      for (chain_bit = NRD; chain_bit > 0; chain_bit = chain_bit - 1) begin
        reads_sum[chain_bit] = 1'b0;
        for (chain_part = 0; chain_part <= chain_bit; chain_part = chain_part + 1) begin
          if (reads_used[chain_part] && pick_reads[chain_bit-chain_part])
            reads_sum[chain_bit] = 1'b1;
        end
      end
      reads_sum[0] = 1'b1;
      if (rank_gnt[chain_rank]) reads_used = reads_sum;
      for (chain_lat = 0; chain_lat < NLAT; chain_lat = chain_lat + 1) begin
        if (rank_gnt[chain_rank] && pick_write[chain_lat]) begin
          writes_used[chain_lat*WRITES_W+:WRITES_W] = {
            writes_used[chain_lat*WRITES_W+:WRITES_W-1], 1'b1
          };
        end
      end
      if (rank_gnt[chain_rank] && pick_log) begin
        credits_left = {1'b0, credits_left[CREDIT_W-1:1]} | {{(CREDIT_W - 1) {1'b0}}, 1'b1};
      end
    end
    credits_taken = log_credits & ~credits_left;
  end

  // GRANTS AND PORTS BY UNIT
  reg [NUNIT*READS_W-1:0] unit_base;
  reg [NUNIT*WRITES_W-1:0] unit_writes;
  reg [NUNIT*NWR-1:0] unit_wport;  // one-hot write port of a granted write
  reg [WRITES_W-1:0] writes_ahead;
  integer back_unit;
  integer back_rank;
  integer back_bit;

  always @* begin
    gnt_o = {NUNIT{1'b0}};
    unit_base = {NUNIT * READS_W{1'b0}};
    unit_writes = {NUNIT * WRITES_W{1'b0}};
    unit_wport = {NUNIT * NWR{1'b0}};
    for (back_unit = 0; back_unit < NUNIT; back_unit = back_unit + 1) begin
      for (back_rank = 0; back_rank < NUNIT; back_rank = back_rank + 1) begin
        if (at_rank[back_rank*NUNIT+back_unit]) begin
          gnt_o[back_unit] = gnt_o[back_unit] || rank_gnt[back_rank];
          unit_base[back_unit*READS_W+:READS_W] = unit_base[back_unit*READS_W+:READS_W]
              | rank_base[back_rank*READS_W+:READS_W];
          unit_writes[back_unit*WRITES_W+:WRITES_W] = unit_writes[back_unit*WRITES_W+:WRITES_W]
              | rank_writes[(back_rank*NLAT+unit_latency(back_unit))*WRITES_W+:WRITES_W];
        end
      end
      writes_ahead = unit_writes[back_unit*WRITES_W+:WRITES_W];
      for (back_bit = 0; back_bit < NWR; back_bit = back_bit + 1) begin
        if (writes_ahead[back_bit] && !writes_ahead[back_bit+1]) begin
          unit_wport[back_unit*NWR+:NWR] = unit_wport[back_unit*NWR+:NWR] |
              nth_free[(unit_latency(back_unit)*NWR+back_bit)*NWR+:NWR];
        end
      end
    end
  end

  // READ PORT AND OPERAND SOURCE ASSIGNMENT
  // A unit's array reads take consecutive ports from the count granted to
  // higher ranks, in slot order.
  reg [NRD-1:0] rd_valid_d;
  reg [NRD*EGA_W-1:0] rd_addr_d;
  reg [NRD-1:0] rd_chk_d;
  reg [NSLOT*NSRC-1:0] opd_src_d;
  reg [READS_W-1:0] before_slot;
  reg [READS_W-1:0] slot_base;
  reg [READS_W-1:0] slot_port;
  reg [NRD-1:0] slot_onehot;
  integer assign_unit;
  integer assign_slot;
  integer assign_bit;
  integer assign_part;
  integer assign_port;

  always @* begin
    rd_valid_d = {NRD{1'b0}};
    rd_addr_d  = {NRD * EGA_W{1'b0}};
    rd_chk_d   = {NRD{1'b0}};
    opd_src_d  = {NSLOT * NSRC{1'b0}};
    for (assign_unit = 0; assign_unit < NUNIT; assign_unit = assign_unit + 1) begin
      slot_base   = unit_base[assign_unit*READS_W+:READS_W];
      before_slot = {{(READS_W - 1) {1'b0}}, 1'b1};
      for (assign_slot = 0; assign_slot < NRD; assign_slot = assign_slot + 1) begin
        for (assign_bit = 0; assign_bit <= NRD; assign_bit = assign_bit + 1) begin
          slot_port[assign_bit] = 1'b0;
          for (assign_part = 0; assign_part <= assign_bit; assign_part = assign_part + 1) begin
            if (slot_base[assign_part] && before_slot[assign_bit-assign_part])
              slot_port[assign_bit] = 1'b1;
          end
        end
        for (assign_port = 0; assign_port < NRD; assign_port = assign_port + 1) begin
          slot_onehot[assign_port] = gnt_o[assign_unit] && slot_array[assign_unit*NRD+assign_slot]
          && slot_port[assign_port] && !slot_port[assign_port+1];
          if (slot_onehot[assign_port]) begin
            rd_valid_d[assign_port] = 1'b1;
            rd_addr_d[assign_port*EGA_W+:EGA_W] =
                req_rd_addr_i[(assign_unit*NRD+assign_slot)*EGA_W+:EGA_W];
            rd_chk_d[assign_port] = req_rd_chk_i[assign_unit*NRD+assign_slot];
          end
        end
        opd_src_d[(assign_unit*NRD+assign_slot)*NSRC+:NSRC] = {
          slot_chain_port[(assign_unit*NRD+assign_slot)*NWR+:NWR]
              & {NWR{gnt_o[assign_unit] && slot_chain[assign_unit*NRD+assign_slot]}},
          slot_onehot
        };
        for (assign_bit = NRD; assign_bit > 0; assign_bit = assign_bit - 1) begin
          before_slot[assign_bit] = before_slot[assign_bit]
              || (before_slot[assign_bit-1] && slot_array[assign_unit*NRD+assign_slot]);
        end
      end
    end
  end

  // ONE-HOT READ SELECTS
  wire [NRD*NEG-1:0] rd_sel_d;

  genvar sel_port;
  genvar sel_address;
  generate
    for (sel_port = 0; sel_port < NRD; sel_port = sel_port + 1) begin : g_sel_port
      for (sel_address = 0; sel_address < NEG; sel_address = sel_address + 1) begin : g_sel
        localparam [EGA_W-1:0] ADDRESS = sel_address;
        assign rd_sel_d[sel_port*NEG+sel_address] =
            rd_valid_d[sel_port] && rd_addr_d[sel_port*EGA_W+:EGA_W] == ADDRESS;
      end
    end
  endgenerate

  // RESERVATION UPDATE
  reg [NWR*DEPTH-1:0] res_valid_d;
  reg [NWR*DEPTH*UNIT_W-1:0] res_unit_d;
  reg [NWR*DEPTH*EGA_W-1:0] res_addr_d;
  reg [NWR*DEPTH*ROB_W-1:0] res_rob_d;
  integer shift_port;
  integer shift_entry;
  integer new_unit;
  integer new_port;
  integer new_entry;

  always @* begin
    res_valid_d = {NWR * DEPTH{1'b0}};
    res_unit_d  = {NWR * DEPTH * UNIT_W{1'b0}};
    res_addr_d  = {NWR * DEPTH * EGA_W{1'b0}};
    res_rob_d   = {NWR * DEPTH * ROB_W{1'b0}};
    new_entry   = 0;
    for (shift_port = 0; shift_port < NWR; shift_port = shift_port + 1) begin
      for (shift_entry = 0; shift_entry < DEPTH - 1; shift_entry = shift_entry + 1) begin
        res_valid_d[shift_port*DEPTH+shift_entry] = res_live[shift_port*DEPTH+shift_entry+1];
        res_unit_d[(shift_port*DEPTH+shift_entry)*UNIT_W+:UNIT_W] =
            res_unit_q[(shift_port*DEPTH+shift_entry+1)*UNIT_W+:UNIT_W];
        res_addr_d[(shift_port*DEPTH+shift_entry)*EGA_W+:EGA_W] =
            res_addr_q[(shift_port*DEPTH+shift_entry+1)*EGA_W+:EGA_W];
        res_rob_d[(shift_port*DEPTH+shift_entry)*ROB_W+:ROB_W] =
            res_rob_q[(shift_port*DEPTH+shift_entry+1)*ROB_W+:ROB_W];
      end
    end
    for (new_unit = 0; new_unit < NUNIT; new_unit = new_unit + 1) begin
      for (new_port = 0; new_port < NWR; new_port = new_port + 1) begin
        if (gnt_o[new_unit] && req_wr_en_i[new_unit] && unit_wport[new_unit*NWR+new_port]) begin
          new_entry = new_port * DEPTH + unit_latency(new_unit) - 1;
          res_valid_d[new_entry] = 1'b1;
          res_unit_d[new_entry*UNIT_W+:UNIT_W] = new_unit[UNIT_W-1:0];
          res_addr_d[new_entry*EGA_W+:EGA_W] = req_wr_addr_i[new_unit*EGA_W+:EGA_W];
          res_rob_d[new_entry*ROB_W+:ROB_W] = req_rob_i[new_unit*ROB_W+:ROB_W];
        end
      end
    end
  end

  // LATER-WRITE VECTOR
  // Built from the shifted entries and the granted writes directly, not from
  // res_addr_d, so the grant reaches it through one gate. Every unit's
  // latency is at least two, so a new write always lands in a later entry.
  reg [NEG-1:0] later_d;
  integer later_port;
  integer later_entry;
  integer later_unit;
  integer later_address;

  always @* begin
    later_d = {NEG{1'b0}};
    for (later_address = 0; later_address < NEG; later_address = later_address + 1) begin
      for (later_port = 0; later_port < NWR; later_port = later_port + 1) begin
        for (later_entry = 2; later_entry < DEPTH; later_entry = later_entry + 1) begin
          if (res_live[later_port*DEPTH+later_entry]
              && res_addr_q[(later_port*DEPTH+later_entry)*EGA_W+:EGA_W]
                 == later_address[EGA_W-1:0])
            later_d[later_address] = 1'b1;
        end
      end
      for (later_unit = 0; later_unit < NUNIT; later_unit = later_unit + 1) begin
        if (gnt_o[later_unit] && req_wr_en_i[later_unit]
            && req_wr_addr_i[later_unit*EGA_W+:EGA_W] == later_address[EGA_W-1:0])
          later_d[later_address] = 1'b1;
      end
    end
  end

  // RESERVATIONS FOR THE LOG IN THE NEXT CYCLE
  // The shifted entries are judged by their ROB index against this cycle's
  // head. New grants are counted by the credits they took, which keeps the
  // grant out of the comparators. A reservation cancelled in the next cycle
  // is still counted for one cycle, which only withholds a credit.
  reg [RESV_W-1:0] log_resv_shifted;
  reg [RESV_W-1:0] log_resv_d;
  integer resv_port;
  integer resv_entry;
  integer resv_bit;

  always @* begin
    log_resv_shifted = {RESV_W{1'b0}};
    for (resv_port = 0; resv_port < NWR; resv_port = resv_port + 1) begin
      for (resv_entry = 1; resv_entry < DEPTH; resv_entry = resv_entry + 1) begin
        if (res_live[resv_port*DEPTH+resv_entry]
            && res_rob_q[(resv_port*DEPTH+resv_entry)*ROB_W+:ROB_W] != rob_head_i)
          log_resv_shifted = log_resv_shifted + 1'b1;
      end
    end
    log_resv_d = log_resv_shifted;
    for (resv_bit = 1; resv_bit < CREDIT_W; resv_bit = resv_bit + 1) begin
      if (credits_taken[resv_bit]) log_resv_d = log_resv_d + 1'b1;
    end
  end

  // STATE
  reg [NRD-1:0] rd_valid_q;
  reg [NRD*NEG-1:0] rd_sel_q;
  reg [NRD*EGA_W-1:0] rd_addr_q;
  reg [NRD-1:0] rd_chk_q;
  reg [NSLOT*NSRC-1:0] opd_src_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= {NWR * DEPTH{1'b0}};
      res_unit_q <= {NWR * DEPTH * UNIT_W{1'b0}};
      res_addr_q <= {NWR * DEPTH * EGA_W{1'b0}};
      res_rob_q <= {NWR * DEPTH * ROB_W{1'b0}};
      later_q <= {NEG{1'b0}};
      log_resv_q <= {RESV_W{1'b0}};
      rd_valid_q <= {NRD{1'b0}};
      rd_sel_q <= {NRD * NEG{1'b0}};
      rd_addr_q <= {NRD * EGA_W{1'b0}};
      rd_chk_q <= {NRD{1'b0}};
      opd_src_q <= {NSLOT * NSRC{1'b0}};
    end else begin
      res_valid_q <= res_valid_d;
      res_unit_q <= res_unit_d;
      res_addr_q <= res_addr_d;
      res_rob_q <= res_rob_d;
      later_q <= later_d;
      log_resv_q <= log_resv_d;
      rd_valid_q <= rd_valid_d;
      rd_sel_q <= rd_sel_d;
      rd_addr_q <= rd_addr_d;
      rd_chk_q <= rd_chk_d;
      opd_src_q <= opd_src_d;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_sel_o   = rd_sel_q;
  assign rd_addr_o  = rd_addr_q;
  assign rd_chk_o   = rd_chk_q;
  assign opd_src_o  = opd_src_q;

  genvar due_port;
  generate
    for (due_port = 0; due_port < NWR; due_port = due_port + 1) begin : g_due
      assign due_valid_o[due_port] = res_valid_q[due_port*DEPTH];
      assign due_unit_o[due_port*UNIT_W+:UNIT_W] = res_unit_q[due_port*DEPTH*UNIT_W+:UNIT_W];
      assign due_addr_o[due_port*EGA_W+:EGA_W] = res_addr_q[due_port*DEPTH*EGA_W+:EGA_W];
      assign due_rob_o[due_port*ROB_W+:ROB_W] = res_rob_q[due_port*DEPTH*ROB_W+:ROB_W];
      assign next_valid_o[due_port] = res_live[due_port*DEPTH+1];
      assign next_addr_o[due_port*EGA_W+:EGA_W] = res_addr_q[(due_port*DEPTH+1)*EGA_W+:EGA_W];
    end
  endgenerate

endmodule
