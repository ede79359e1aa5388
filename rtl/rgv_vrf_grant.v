// Grant chain of the register-file arbiter: the ranked requests, then a first micro-op from what is left.
module rgv_vrf_grant #(
    parameter integer NUNIT = 5,
    parameter integer NRD   = 3,
    parameter integer NWR   = 2,
    parameter integer DEPTH = 5
) (
    rank_ok_i,
    rank_reads_i,
    rank_write_i,
    rank_log_i,
    first_ok_i,
    ds_valid_i,
    unit_reads_i,
    unit_write_i,
    unit_log_i,
    free_count_i,
    log_credits_i,
    rank_gnt_o,
    rank_base_o,
    rank_writes_o,
    left_reads_o,
    left_writes_o,
    first_gnt_o,
    credits_taken_o
);

  `include "rgv_defines.vh"

  localparam integer NLAT = DEPTH + 1;
  localparam integer READS_W = NRD + 1;  // thermometer, bit k: at least k reads
  localparam integer WRITES_W = NWR + 1;  // thermometer, bit k: at least k writes or free ports
  localparam integer CREDIT_W = NUNIT + 1;  // thermometer, bit k: at least k log entries
  localparam integer NNODE = (1 << (NUNIT + 1)) - 1;

  // requests by rank
  input wire [NUNIT-1:0] rank_ok_i;  // ready and allowed, the late inputs
  input wire [NUNIT*READS_W-1:0] rank_reads_i;
  input wire [NUNIT*NLAT-1:0] rank_write_i;
  input wire [NUNIT-1:0] rank_log_i;

  // first micro-ops by unit
  input wire [NUNIT-1:0] first_ok_i;
  input wire [NUNIT-1:0] ds_valid_i;
  input wire [NUNIT*READS_W-1:0] unit_reads_i;
  input wire [NUNIT*NLAT-1:0] unit_write_i;
  input wire [NUNIT-1:0] unit_log_i;

  // resources
  input wire [NLAT*WRITES_W-1:0] free_count_i;
  input wire [CREDIT_W-1:0] log_credits_i;

  output reg [NUNIT-1:0] rank_gnt_o;
  output reg [NUNIT*READS_W-1:0] rank_base_o;  // array reads granted to higher ranks
  output reg [NUNIT*NLAT*WRITES_W-1:0] rank_writes_o;  // writes granted to higher ranks, by latency
  output reg [READS_W-1:0] left_reads_o;
  output reg [NLAT*WRITES_W-1:0] left_writes_o;
  output reg [NUNIT-1:0] first_gnt_o;
  output reg [CREDIT_W-1:0] credits_taken_o;  // thermometer: credits this cycle's grants took

  // FIT OF ONE MICRO-OP IN WHAT HIGHER RANKS LEFT
  // Read ports and write ports used, and log credits left, are thermometer
  // counts. The oldest instruction needs no credit.
  function automatic fits;
    input [READS_W-1:0] reads_used;
    input [NLAT*WRITES_W-1:0] writes_used;
    input credit_left;  // at least one log credit
    input [READS_W-1:0] want_reads;
    input [NLAT-1:0] want_write;
    input want_log;
    input [NLAT*WRITES_W-1:0] free;
    integer fit_bit;
    integer fit_lat;
    begin
      fits = !want_log || credit_left;
      for (fit_bit = 1; fit_bit <= NRD; fit_bit = fit_bit + 1) begin
        if (reads_used[fit_bit] && want_reads[NRD+1-fit_bit]) fits = 1'b0;
      end
      for (fit_lat = 0; fit_lat < NLAT; fit_lat = fit_lat + 1) begin
        if (want_write[fit_lat]
            && !(|(free[fit_lat*WRITES_W+1+:NWR] & ~writes_used[fit_lat*WRITES_W+1+:NWR])))
          fits = 1'b0;
      end
    end
  endfunction

  function automatic [READS_W-1:0] reads_add;
    input [READS_W-1:0] reads_used;
    input [READS_W-1:0] want_reads;
    integer add_bit;
    integer add_part;
    begin
      reads_add = {{(READS_W - 1) {1'b0}}, 1'b1};
      for (add_bit = 1; add_bit <= NRD; add_bit = add_bit + 1) begin
        for (add_part = 0; add_part <= add_bit; add_part = add_part + 1) begin
          if (reads_used[add_part] && want_reads[add_bit-add_part]) reads_add[add_bit] = 1'b1;
        end
      end
    end
  endfunction

  function automatic [NLAT*WRITES_W-1:0] writes_add;
    input [NLAT*WRITES_W-1:0] writes_used;
    input [NLAT-1:0] want_write;
    integer add_lat;
    begin
      writes_add = writes_used;
      for (add_lat = 0; add_lat < NLAT; add_lat = add_lat + 1) begin
        if (want_write[add_lat])
          writes_add[add_lat*WRITES_W+:WRITES_W] = {
            writes_used[add_lat*WRITES_W+:WRITES_W-1], 1'b1
          };
      end
    end
  endfunction

  // GRANT TREE
  // The resources used by the ranks above rank r depend only on which of
  // them were ready, so they are worked out for every such history from the
  // demands alone. The ready bits, which come last, then only select a node.
  // Node 2^q-1+m stands for ranks 0 to q-1 with ready bits m.
  reg [NNODE*READS_W-1:0] node_reads;
  reg [NNODE*NLAT*WRITES_W-1:0] node_writes;
  reg [NNODE*CREDIT_W-1:0] node_credits;
  reg [NNODE-1:0] node_fit;
  integer tree_level;
  integer tree_history;
  integer tree_node;
  integer tree_child;

  always @* begin
    node_reads = {NNODE * READS_W{1'b0}};
    node_writes = {NNODE * NLAT * WRITES_W{1'b0}};
    node_credits = {NNODE * CREDIT_W{1'b0}};
    node_fit = {NNODE{1'b0}};
    node_reads[0+:READS_W] = {{(READS_W - 1) {1'b0}}, 1'b1};
    node_writes[0+:NLAT*WRITES_W] = {NLAT{{(WRITES_W - 1) {1'b0}}, 1'b1}};
    node_credits[0+:CREDIT_W] = log_credits_i;
    for (tree_level = 0; tree_level < NUNIT; tree_level = tree_level + 1) begin
      for (
          tree_history = 0; tree_history < (1 << tree_level); tree_history = tree_history + 1
      ) begin
        tree_node = (1 << tree_level) - 1 + tree_history;
        node_fit[tree_node] = fits(
          node_reads[tree_node*READS_W+:READS_W],
          node_writes[tree_node*NLAT*WRITES_W+:NLAT*WRITES_W],
          node_credits[tree_node*CREDIT_W+1],
          rank_reads_i[tree_level*READS_W+:READS_W],
          rank_write_i[tree_level*NLAT+:NLAT],
          rank_log_i[tree_level],
          free_count_i
        );

        tree_child = (1 << (tree_level + 1)) - 1 + tree_history;
        node_reads[tree_child*READS_W+:READS_W] = node_reads[tree_node*READS_W+:READS_W];
        node_writes[tree_child*NLAT*WRITES_W+:NLAT*WRITES_W] =
            node_writes[tree_node*NLAT*WRITES_W+:NLAT*WRITES_W];
        node_credits[tree_child*CREDIT_W+:CREDIT_W] = node_credits[tree_node*CREDIT_W+:CREDIT_W];

        tree_child = tree_child + (1 << tree_level);
        node_reads[tree_child*READS_W+:READS_W] = node_reads[tree_node*READS_W+:READS_W];
        node_writes[tree_child*NLAT*WRITES_W+:NLAT*WRITES_W] =
            node_writes[tree_node*NLAT*WRITES_W+:NLAT*WRITES_W];
        node_credits[tree_child*CREDIT_W+:CREDIT_W] = node_credits[tree_node*CREDIT_W+:CREDIT_W];
        if (node_fit[tree_node]) begin
          node_reads[tree_child*READS_W+:READS_W] = reads_add(
              node_reads[tree_node*READS_W+:READS_W], rank_reads_i[tree_level*READS_W+:READS_W]);
          node_writes[tree_child*NLAT*WRITES_W+:NLAT*WRITES_W] =
              writes_add(node_writes[tree_node*NLAT*WRITES_W+:NLAT*WRITES_W],
                         rank_write_i[tree_level*NLAT+:NLAT]);
          if (rank_log_i[tree_level])
            node_credits[tree_child*CREDIT_W+:CREDIT_W] = {
              1'b0, node_credits[tree_node*CREDIT_W+1+:CREDIT_W-1]
            };
        end
      end
    end
  end

  // GRANTS IN RANK ORDER
  // A micro-op that does not fit takes nothing and lower ranks may still be
  // granted.
  reg [CREDIT_W-1:0] left_credits;
  reg [NUNIT-1:0] history;
  integer grant_rank;
  integer grant_history;

  always @* begin
    rank_gnt_o = {NUNIT{1'b0}};
    rank_base_o = {NUNIT * READS_W{1'b0}};
    rank_writes_o = {NUNIT * NLAT * WRITES_W{1'b0}};
    left_reads_o = {READS_W{1'b0}};
    left_writes_o = {NLAT * WRITES_W{1'b0}};
    left_credits = {CREDIT_W{1'b0}};
    for (grant_rank = 0; grant_rank <= NUNIT; grant_rank = grant_rank + 1) begin
      for (
          grant_history = 0; grant_history < (1 << grant_rank); grant_history = grant_history + 1
      ) begin
        history = grant_history[NUNIT-1:0];
        if ((rank_ok_i & ~({NUNIT{1'b1}} << grant_rank)) == history) begin
          if (grant_rank < NUNIT) begin
            rank_gnt_o[grant_rank] = rank_ok_i[grant_rank]
                && node_fit[(1<<grant_rank)-1+grant_history];
            rank_base_o[grant_rank*READS_W+:READS_W] =
                node_reads[((1<<grant_rank)-1+grant_history)*READS_W+:READS_W];
            rank_writes_o[grant_rank*NLAT*WRITES_W+:NLAT*WRITES_W] =
                node_writes[((1<<grant_rank)-1+grant_history)*NLAT*WRITES_W+:NLAT*WRITES_W];
          end else begin
            left_reads_o = node_reads[((1<<grant_rank)-1+grant_history)*READS_W+:READS_W];
            left_writes_o =
                node_writes[((1<<grant_rank)-1+grant_history)*NLAT*WRITES_W+:NLAT*WRITES_W];
            left_credits = node_credits[((1<<grant_rank)-1+grant_history)*CREDIT_W+:CREDIT_W];
          end
        end
      end
    end
  end

  // FIRST MICRO-OPS
  // A first request takes only what every other request left, so the late
  // dispatch decision reaches nothing but its own grant, read selects and
  // reservation. Dispatch is one-hot, so at most one is granted.
  reg [NUNIT-1:0] first_fit;
  reg [CREDIT_W-1:0] final_credits;
  integer taken_bit;
  integer taken_left;
  integer first_unit;

  always @* begin
    for (first_unit = 0; first_unit < NUNIT; first_unit = first_unit + 1) begin
      first_fit[first_unit] = fits(
        left_reads_o,
        left_writes_o,
        left_credits[1],
        unit_reads_i[first_unit*READS_W+:READS_W],
        unit_write_i[first_unit*NLAT+:NLAT],
        unit_log_i[first_unit],
        free_count_i
      );
      first_gnt_o[first_unit] = first_ok_i[first_unit] && first_fit[first_unit]
          && ds_valid_i[first_unit];
    end
    final_credits = left_credits;
    if (|(first_gnt_o & unit_log_i)) final_credits = {1'b0, left_credits[CREDIT_W-1:1]};
    credits_taken_o = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
    for (taken_bit = 1; taken_bit < CREDIT_W; taken_bit = taken_bit + 1) begin
      for (taken_left = 0; taken_left + taken_bit < CREDIT_W; taken_left = taken_left + 1) begin
        if (final_credits[taken_left] && !final_credits[taken_left+1]
            && log_credits_i[taken_left+taken_bit])
          credits_taken_o[taken_bit] = 1'b1;
      end
    end
  end

endmodule
