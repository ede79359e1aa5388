// Fixed delay of D cycles for a bundle of core signals.
`include "rgv_lks_widths.vh"

module rgv_lks_delay #(
    parameter integer WIDTH = 1
) (
    input  wire             clk_i,
    input  wire             rst_ni,
    input  wire [WIDTH-1:0] data_i,
    output wire [WIDTH-1:0] data_o
);

  `include "rgv_lks_defs.vh"

  // STAGES
  // Stage 0 holds the bundle of the previous cycle and stage D-1 the bundle of D cycles ago.
  genvar stage;
  generate
    for (stage = 0; stage < LKS_DELAY; stage = stage + 1) begin : g_stage
      reg  [WIDTH-1:0] data_q;
      wire [WIDTH-1:0] data_d;

      if (stage == 0) begin : g_first
        assign data_d = data_i;
      end else begin : g_next
        assign data_d = g_stage[stage-1].data_q;
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          data_q <= {WIDTH{1'b0}};
        end else begin
          data_q <= data_d;
        end
      end
    end
  endgenerate

  assign data_o = g_stage[LKS_DELAY-1].data_q;

endmodule
