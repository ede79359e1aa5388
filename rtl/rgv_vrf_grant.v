// Grant decision of the register-file arbiter: the ranked requests in priority order, then a first micro-op from what is left.
`include "rgv_widths.vh"

module rgv_vrf_grant #(
    parameter integer NUNIT    = 5,
    parameter integer NRD      = 3,
    parameter integer NWR      = 2,
    parameter integer DEPTH    = 5,
    parameter integer NLAT     = DEPTH + 1,
    parameter integer READS_W  = NRD + 1,    // thermometer, bit k: at least k reads
    parameter integer WRITES_W = NWR + 1,    // thermometer, bit k: at least k writes or free ports
    parameter integer CREDIT_W = NUNIT + 1   // thermometer, bit k: at least k log entries
) (
    // requests
    input wire [NUNIT-1:0] unit_ok_i,  // ready and allowed, not a first micro-op
    input wire [NUNIT*NUNIT-1:0] ahead_i,  // bit v*NUNIT+u: unit v is served before unit u
    input wire [NUNIT-1:0] first_i,  // a first micro-op, served after every ranked request
    input wire [NUNIT-1:0] first_ok_i,
    input wire [NUNIT-1:0] ds_valid_i,
    // demands
    input wire [NUNIT*NRD-1:0] slot_array_i,  // slots read through an array port
    input wire [NUNIT*NLAT-1:0] unit_write_i,  // one-hot write latency
    input wire [NUNIT-1:0] unit_log_i,  // the write takes a log credit
    // resources
    input wire [NLAT*WRITES_W-1:0] free_count_i,
    input wire [CREDIT_W-1:0] log_credits_i,
    output reg [NUNIT-1:0] gnt_o,  // ranked requests
    output reg [NUNIT-1:0] first_gnt_o,
    output wire [NUNIT*NRD*READS_W-1:0] slot_port_o,  // thermometer: read port of an array slot
    output wire [NUNIT*WRITES_W-1:0] unit_writes_o,  // writes at its latency granted before it
    output reg [CREDIT_W-1:0] credits_taken_o  // thermometer: credits this cycle's grants took
);

  `include "rgv_defines.vh"

  localparam integer NSET = 1 << NUNIT;
  localparam integer HELD_W = NRD + 2;  // thermometer counts, one above the read ports
  localparam integer LOW_UNITS = NUNIT / 2;
  localparam integer NLOW = 1 << LOW_UNITS;
  localparam integer NHIGH = NSET / NLOW;
  localparam integer LOGS_W = $clog2(CREDIT_W);

  // THERMOMETER SUMS
  // Counts are thermometers, bit k: at least k. A sum over a set of units is
  // formed from the sums over its lower and its upper units, each worked out
  // for every subset, so no count ripples through all five units.
  function automatic [HELD_W-1:0] held_sum;
    input [HELD_W-1:0] left;
    input [HELD_W-1:0] right;
    integer sum_bit;
    integer sum_part;
    begin
      held_sum = {HELD_W{1'b0}};
      for (sum_bit = 0; sum_bit < HELD_W; sum_bit = sum_bit + 1) begin
        for (sum_part = 0; sum_part <= sum_bit; sum_part = sum_part + 1) begin
          if (left[sum_part] && right[sum_bit-sum_part]) held_sum[sum_bit] = 1'b1;
        end
      end
    end
  endfunction

  function automatic [CREDIT_W-1:0] logs_sum;
    input [CREDIT_W-1:0] left;
    input [CREDIT_W-1:0] right;
    integer sum_bit;
    integer sum_part;
    begin
      logs_sum = {CREDIT_W{1'b0}};
      for (sum_bit = 0; sum_bit < CREDIT_W; sum_bit = sum_bit + 1) begin
        for (sum_part = 0; sum_part <= sum_bit; sum_part = sum_part + 1) begin
          if (left[sum_part] && right[sum_bit-sum_part]) logs_sum[sum_bit] = 1'b1;
        end
      end
    end
  endfunction

  localparam [HELD_W-1:0] HELD_NONE = {{(HELD_W - 1) {1'b0}}, 1'b1};
  localparam [HELD_W-1:0] HELD_ONE = {{(HELD_W - 2) {1'b0}}, 2'b11};

  reg [NUNIT*HELD_W-1:0] unit_reads;
  integer reads_unit;
  integer reads_slot;

  always @* begin
    for (reads_unit = 0; reads_unit < NUNIT; reads_unit = reads_unit + 1) begin
      unit_reads[reads_unit*HELD_W+:HELD_W] = HELD_NONE;
      for (reads_slot = 0; reads_slot < NRD; reads_slot = reads_slot + 1) begin
        if (slot_array_i[reads_unit*NRD+reads_slot])
          unit_reads[reads_unit*HELD_W+:HELD_W] = held_sum(
              unit_reads[reads_unit*HELD_W+:HELD_W], HELD_ONE);
      end
    end
  end

  // FEASIBLE UNIT SETS
  // Bit s is set when the units of set s fit together: their array reads in
  // the read ports, their writes in the free ports of each latency, and their
  // logged writes in the credits.
  reg [NSET-1:0] feasible;
  reg [NLOW*HELD_W-1:0] low_reads;
  reg [NHIGH*HELD_W-1:0] high_reads;
  reg [HELD_W-1:0] set_reads;
  reg [NLOW*CREDIT_W-1:0] low_logs;
  reg [NHIGH*CREDIT_W-1:0] high_logs;
  reg [CREDIT_W-1:0] set_logs;  // thermometer, bit k: at least k logged writes
  reg [NWR+1:0] writes_held;  // thermometer, bit k: at least k writes
  integer part_index;
  integer part_unit;
  integer set_index;
  integer set_unit;
  integer set_lat;
  integer set_bit;

  always @* begin
    for (part_index = 0; part_index < NLOW; part_index = part_index + 1) begin
      low_logs[part_index*CREDIT_W+:CREDIT_W] = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
      for (part_unit = 0; part_unit < LOW_UNITS; part_unit = part_unit + 1) begin
        if (part_index[part_unit] && unit_log_i[part_unit])
          low_logs[part_index*CREDIT_W+:CREDIT_W] = {
            low_logs[part_index*CREDIT_W+:CREDIT_W-1], 1'b1
          };
      end
    end
    for (part_index = 0; part_index < NHIGH; part_index = part_index + 1) begin
      high_logs[part_index*CREDIT_W+:CREDIT_W] = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
      for (part_unit = 0; part_unit < NUNIT - LOW_UNITS; part_unit = part_unit + 1) begin
        if (part_index[part_unit] && unit_log_i[LOW_UNITS+part_unit])
          high_logs[part_index*CREDIT_W+:CREDIT_W] = {
            high_logs[part_index*CREDIT_W+:CREDIT_W-1], 1'b1
          };
      end
    end

    for (part_index = 0; part_index < NLOW; part_index = part_index + 1) begin
      low_reads[part_index*HELD_W+:HELD_W] = HELD_NONE;
      for (part_unit = 0; part_unit < LOW_UNITS; part_unit = part_unit + 1) begin
        if (part_index[part_unit])
          low_reads[part_index*HELD_W+:HELD_W] = held_sum(
              low_reads[part_index*HELD_W+:HELD_W], unit_reads[part_unit*HELD_W+:HELD_W]);
      end
    end
    for (part_index = 0; part_index < NHIGH; part_index = part_index + 1) begin
      high_reads[part_index*HELD_W+:HELD_W] = HELD_NONE;
      for (part_unit = 0; part_unit < NUNIT - LOW_UNITS; part_unit = part_unit + 1) begin
        if (part_index[part_unit])
          high_reads[part_index*HELD_W+:HELD_W] = held_sum(
              high_reads[part_index*HELD_W+:HELD_W],
              unit_reads[(LOW_UNITS+part_unit)*HELD_W+:HELD_W]);
      end
    end

    for (set_index = 0; set_index < NSET; set_index = set_index + 1) begin
      set_reads = held_sum(low_reads[(set_index%NLOW)*HELD_W+:HELD_W],
                           high_reads[(set_index/NLOW)*HELD_W+:HELD_W]);
      feasible[set_index] = !set_reads[NRD+1];

      set_logs = logs_sum(low_logs[(set_index%NLOW)*CREDIT_W+:CREDIT_W],
                          high_logs[(set_index/NLOW)*CREDIT_W+:CREDIT_W]);
      for (set_bit = 1; set_bit < CREDIT_W; set_bit = set_bit + 1) begin
        if (set_logs[set_bit] && !log_credits_i[set_bit]) feasible[set_index] = 1'b0;
      end

      for (set_lat = 0; set_lat < NLAT; set_lat = set_lat + 1) begin
        writes_held = {{(NWR + 1) {1'b0}}, 1'b1};
        for (set_unit = 0; set_unit < NUNIT; set_unit = set_unit + 1) begin
          if (set_index[set_unit] && unit_write_i[set_unit*NLAT+set_lat])
            writes_held = {writes_held[NWR:0], 1'b1};
        end
        if (writes_held[NWR+1]) feasible[set_index] = 1'b0;
        for (set_bit = 1; set_bit <= NWR; set_bit = set_bit + 1) begin
          if (writes_held[set_bit] && !free_count_i[set_lat*WRITES_W+set_bit])
            feasible[set_index] = 1'b0;
        end
      end
    end
  end

  // GRANTED SET
  // The ranked requests are served in the order given by ahead_i, and each
  // one is granted when it is ready and fits beside those granted before it.
  // Rather than ripple through that order, every set of units is tested at
  // once: a set is the granted one when it fits, its members are ready, and
  // every other ready unit fails to fit beside the members served before it.
  // Taken in order, only the greedy result passes, so the sets tested are
  // one-hot. A set that fits also fits without any of its members, so the
  // members need no test of their own.
  reg [NSET-1:0] chosen;
  reg [NSET*NUNIT-1:0] outside_fits;  // a unit outside the set would fit in it
  reg [NUNIT-1:0] served_set;  // the unit and the members served before it
  integer cand_index;
  integer cand_unit;
  integer cand_other;

  // The ready bits arrive last, so they meet the fits in the final AND.
  always @* begin
    for (cand_index = 0; cand_index < NSET; cand_index = cand_index + 1) begin
      for (cand_unit = 0; cand_unit < NUNIT; cand_unit = cand_unit + 1) begin
        for (cand_other = 0; cand_other < NUNIT; cand_other = cand_other + 1) begin
          served_set[cand_other] = cand_other != cand_unit && cand_index[cand_other]
              && ahead_i[cand_other*NUNIT+cand_unit];
        end
        served_set[cand_unit] = 1'b1;
        outside_fits[cand_index*NUNIT+cand_unit] = !cand_index[cand_unit]
            && feasible[served_set];
      end
    end
    for (cand_index = 0; cand_index < NSET; cand_index = cand_index + 1) begin
      chosen[cand_index] = feasible[cand_index];
      for (cand_unit = 0; cand_unit < NUNIT; cand_unit = cand_unit + 1) begin
        if (cand_index[cand_unit]) chosen[cand_index] = chosen[cand_index] && unit_ok_i[cand_unit];
        else
          chosen[cand_index] = chosen[cand_index]
              && !(unit_ok_i[cand_unit] && outside_fits[cand_index*NUNIT+cand_unit]);
      end
    end
  end

  // PORTS TAKEN BEFORE EACH UNIT
  // Worked out for every set from the demands, so the chosen set only
  // selects them. A first micro-op follows every ranked grant. A unit's array
  // reads take consecutive ports after those granted before it, in slot
  // order.
  genvar port_unit;
  generate
    for (port_unit = 0; port_unit < NUNIT; port_unit = port_unit + 1) begin : g_ports
      reg [NUNIT*HELD_W-1:0] other_reads;  // reads of each other unit served before this one
      reg [NUNIT-1:0] other_writes;  // its write, when at this unit's latency
      reg [NLOW*HELD_W-1:0] low_before;
      reg [NHIGH*HELD_W-1:0] high_before;
      reg [NLOW*HELD_W-1:0] low_writes;
      reg [NHIGH*HELD_W-1:0] high_writes;
      reg [NSET*NRD*READS_W-1:0] set_port;
      reg [NSET*WRITES_W-1:0] set_writes;
      reg [NRD*READS_W-1:0] chosen_port;
      reg [WRITES_W-1:0] chosen_writes;

      // A granted set holds no more reads or writes than there are ports, so
      // the top bits of these sums are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [HELD_W-1:0] base_reads;
      reg [HELD_W-1:0] base_writes;
      reg [HELD_W-1:0] slot_reads;
      /* verilator lint_on UNUSEDSIGNAL */
      reg ahead_member;
      integer base_index;
      integer base_other;
      integer base_slot;

      always @* begin
        for (base_other = 0; base_other < NUNIT; base_other = base_other + 1) begin
          ahead_member = base_other != port_unit
              && (first_i[port_unit] || ahead_i[base_other*NUNIT+port_unit]);
          other_reads[base_other*HELD_W+:HELD_W] = ahead_member
              ? unit_reads[base_other*HELD_W+:HELD_W] : HELD_NONE;
          other_writes[base_other] = ahead_member
              && (|(unit_write_i[base_other*NLAT+:NLAT] & unit_write_i[port_unit*NLAT+:NLAT]));
        end

        for (base_index = 0; base_index < NLOW; base_index = base_index + 1) begin
          low_before[base_index*HELD_W+:HELD_W]  = HELD_NONE;
          low_writes[base_index*HELD_W+:HELD_W] = HELD_NONE;
          for (base_other = 0; base_other < LOW_UNITS; base_other = base_other + 1) begin
            if (base_index[base_other]) begin
              low_before[base_index*HELD_W+:HELD_W] = held_sum(
                  low_before[base_index*HELD_W+:HELD_W], other_reads[base_other*HELD_W+:HELD_W]);
              if (other_writes[base_other])
                low_writes[base_index*HELD_W+:HELD_W] = {
                  low_writes[base_index*HELD_W+:HELD_W-1], 1'b1
                };
            end
          end
        end
        for (base_index = 0; base_index < NHIGH; base_index = base_index + 1) begin
          high_before[base_index*HELD_W+:HELD_W]  = HELD_NONE;
          high_writes[base_index*HELD_W+:HELD_W] = HELD_NONE;
          for (base_other = 0; base_other < NUNIT - LOW_UNITS; base_other = base_other + 1) begin
            if (base_index[base_other]) begin
              high_before[base_index*HELD_W+:HELD_W] = held_sum(
                  high_before[base_index*HELD_W+:HELD_W],
                  other_reads[(LOW_UNITS+base_other)*HELD_W+:HELD_W]);
              if (other_writes[LOW_UNITS+base_other])
                high_writes[base_index*HELD_W+:HELD_W] = {
                  high_writes[base_index*HELD_W+:HELD_W-1], 1'b1
                };
            end
          end
        end

        for (base_index = 0; base_index < NSET; base_index = base_index + 1) begin
          base_reads = held_sum(low_before[(base_index%NLOW)*HELD_W+:HELD_W],
                                high_before[(base_index/NLOW)*HELD_W+:HELD_W]);
          base_writes = held_sum(low_writes[(base_index%NLOW)*HELD_W+:HELD_W],
                                 high_writes[(base_index/NLOW)*HELD_W+:HELD_W]);
          slot_reads = base_reads;
          for (base_slot = 0; base_slot < NRD; base_slot = base_slot + 1) begin
            set_port[(base_index*NRD+base_slot)*READS_W+:READS_W] = slot_reads[READS_W-1:0];
            if (slot_array_i[port_unit*NRD+base_slot])
              slot_reads = {slot_reads[HELD_W-2:0], 1'b1};
          end
          set_writes[base_index*WRITES_W+:WRITES_W] = base_writes[WRITES_W-1:0];
        end
      end

      always @* begin
        chosen_port   = {NRD * READS_W{1'b0}};
        chosen_writes = {WRITES_W{1'b0}};
        for (base_index = 0; base_index < NSET; base_index = base_index + 1) begin
          chosen_port = chosen_port
              | ({NRD * READS_W{chosen[base_index]}} & set_port[base_index*NRD*READS_W+:NRD*READS_W]);
          chosen_writes = chosen_writes
              | ({WRITES_W{chosen[base_index]}} & set_writes[base_index*WRITES_W+:WRITES_W]);
        end
      end

      assign slot_port_o[port_unit*NRD*READS_W+:NRD*READS_W] = chosen_port;
      assign unit_writes_o[port_unit*WRITES_W+:WRITES_W] = chosen_writes;
    end
  endgenerate

  // GRANTS
  // A first request takes only what every ranked request left, so the late
  // dispatch decision reaches nothing but its own grant, read selects and
  // reservation. Dispatch is one-hot, so at most one is granted.
  reg [NUNIT-1:0] first_fit;
  reg [LOGS_W-1:0] taken_count;
  integer grant_index;
  integer grant_unit;
  integer grant_bit;
  integer first_unit;

  always @* begin
    gnt_o = {NUNIT{1'b0}};
    first_fit = {NUNIT{1'b0}};
    for (grant_index = 0; grant_index < NSET; grant_index = grant_index + 1) begin
      for (grant_unit = 0; grant_unit < NUNIT; grant_unit = grant_unit + 1) begin
        if (grant_index[grant_unit]) begin
          gnt_o[grant_unit] = gnt_o[grant_unit] || chosen[grant_index];
        end else begin
          first_fit[grant_unit] = first_fit[grant_unit] || (chosen[grant_index]
              && feasible[grant_index|(1<<grant_unit)]);
        end
      end
    end
    for (first_unit = 0; first_unit < NUNIT; first_unit = first_unit + 1) begin
      first_gnt_o[first_unit] = first_ok_i[first_unit] && first_fit[first_unit]
          && ds_valid_i[first_unit];
    end

    taken_count = {LOGS_W{1'b0}};
    for (grant_unit = 0; grant_unit < NUNIT; grant_unit = grant_unit + 1) begin
      taken_count = taken_count
          + {{(LOGS_W - 1) {1'b0}}, (gnt_o[grant_unit] || first_gnt_o[grant_unit])
             && unit_log_i[grant_unit]};
    end
    for (grant_bit = 0; grant_bit < CREDIT_W; grant_bit = grant_bit + 1) begin
      credits_taken_o[grant_bit] = taken_count >= grant_bit[LOGS_W-1:0];
    end
  end

endmodule
