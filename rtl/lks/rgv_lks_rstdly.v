// Core resets: the main core follows the block reset, the shadow core leaves it D edges later.
`include "rgv_lks_widths.vh"

module rgv_lks_rstdly (
    input  wire clk_i,
    input  wire rst_ni,
    output wire main_rst_no,
    output wire shadow_rst_no
);

  `include "rgv_lks_defs.vh"

  // RELEASE DELAY
  // The chain is cleared asynchronously with the block reset and fills with ones
  // from the first edge after release, so the shadow's reset is asserted at once
  // and released on the D-th edge.
  reg [LKS_DELAY-1:0] rstdly_chain_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rstdly_chain_q <= {LKS_DELAY{1'b0}};
    end else begin
      rstdly_chain_q <= {rstdly_chain_q[LKS_DELAY-2:0], 1'b1};
    end
  end

  assign main_rst_no   = rst_ni;
  assign shadow_rst_no = rstdly_chain_q[LKS_DELAY-1];

endmodule
