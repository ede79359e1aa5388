// SEW-segmented 128-bit adder built from one 35-bit carry chain per lane.
`include "rgv_widths.vh"

module rgv_alu_add (
    input  wire [    `RGV_EG_W-1:0] a_i,
    input  wire [    `RGV_EG_W-1:0] b_i,
    input  wire [`RGV_EG_BYTES-1:0] cin_i,   // per byte, taken where an element starts
    input  wire [   `RGV_SEW_W-1:0] esew_i,  // element width code
    output wire [    `RGV_EG_W-1:0] sum_o,
    output wire [`RGV_EG_BYTES-1:0] cout_o   // carry out of each byte, valid at element tops
);

  `include "rgv_defines.vh"

  localparam integer LANE_BYTES = 4;
  localparam integer CHAIN_W = 35;

  genvar lane;
  genvar gap;
  generate
    for (lane = 0; lane < RGV_LANES; lane = lane + 1) begin : g_lane
      wire [LANE_BYTES-2:0] gap_a;
      wire [LANE_BYTES-2:0] gap_b;
      wire [   CHAIN_W-1:0] chain_a;
      wire [   CHAIN_W-1:0] chain_b;
      wire [   CHAIN_W-1:0] chain_sum;
      wire                  chain_cout;

      // Gap bits between bytes: 1/0 passes the carry, cin/cin starts an element.
      for (gap = 1; gap < LANE_BYTES; gap = gap + 1) begin : g_gap
        wire starts;
        assign starts = (esew_i == RGV_SEW_8) || ((esew_i == RGV_SEW_16) && (gap == 2));
        assign gap_a[gap-1] = starts ? cin_i[lane*LANE_BYTES+gap] : 1'b1;
        assign gap_b[gap-1] = starts ? cin_i[lane*LANE_BYTES+gap] : 1'b0;
      end

      assign chain_a = {
        a_i[lane*32+24+:8],
        gap_a[2],
        a_i[lane*32+16+:8],
        gap_a[1],
        a_i[lane*32+8+:8],
        gap_a[0],
        a_i[lane*32+:8]
      };
      assign chain_b = {
        b_i[lane*32+24+:8],
        gap_b[2],
        b_i[lane*32+16+:8],
        gap_b[1],
        b_i[lane*32+8+:8],
        gap_b[0],
        b_i[lane*32+:8]
      };
      assign {chain_cout, chain_sum} = {1'b0, chain_a} + {1'b0, chain_b} + {{CHAIN_W{1'b0}}, cin_i[lane*LANE_BYTES]};

      assign sum_o[lane*32+:32] = {
        chain_sum[34:27], chain_sum[25:18], chain_sum[16:9], chain_sum[7:0]
      };
      assign cout_o[lane*LANE_BYTES+:LANE_BYTES] = {
        chain_cout, chain_sum[26], chain_sum[17], chain_sum[8]
      };
    end
  endgenerate

endmodule
