// Register held in three copies, voted on read and rewritten every cycle.
module rgv_lks_tmr #(
    parameter integer         W     = 1,
    parameter         [W-1:0] RESET = {W{1'b0}}
) (
    input  wire         clk_i,
    input  wire         rst_ni,
    input  wire         we_i,     // load d_i instead of the vote
    input  wire [W-1:0] d_i,
    output wire [W-1:0] q_o,      // majority of the copies
    output wire         differ_o  // some copy disagrees with another
);

  wire [W-1:0] copy[0:2];
  wire [W-1:0] next = we_i ? d_i : q_o;

  // COPIES
  // Every copy is its own flop, kept apart from the others in synthesis.
  genvar index;
  generate
    for (index = 0; index < 3; index = index + 1) begin : g_copy
      (* keep = "true" *) reg [W-1:0] copy_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          copy_q <= RESET;
        end else begin
          copy_q <= next;
        end
      end

      assign copy[index] = copy_q;
    end
  endgenerate

  // VOTE
  assign q_o = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
  assign differ_o = (copy[0] != copy[1]) || (copy[1] != copy[2]);

endmodule
