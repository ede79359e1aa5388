// One scoreboard copy, which loads the vote of all three copies with the cycle's updates applied.
`include "rgv_widths.vh"

(* keep_hierarchy = "yes" *)
module rgv_sb_copy #(
    parameter integer NREG       = 32,
    parameter integer EGS        = 4,
    parameter integer COUNT_W    = 2,
    parameter integer PARITY_BIT = EGS * COUNT_W,
    parameter integer ENTRY_W    = PARITY_BIT + 1,
    parameter integer SB_W       = NREG * ENTRY_W,
    parameter integer NEG        = NREG * EGS
) (
    input  wire                           clk_i,
    input  wire                           rst_ni,
    input  wire                           flush_i,
    // Parity is recomputed after the vote, so the stored parity bits are not read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             3*SB_W-1:0] copies_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                           ds_valid_i,
    input  wire [                NEG-1:0] ds_inc_i,
    input  wire [           `RGV_NWR-1:0] wb_valid_i,
    input  wire [`RGV_NWR*`RGV_EGA_W-1:0] wb_addr_i,
    output wire [               SB_W-1:0] entry_o
);

  `include "rgv_defines.vh"

  // ENTRY LAYOUT
  localparam [COUNT_W:0] COUNT_TOP = 3'd3;

  (* keep = "true" *) reg [SB_W-1:0] entry_q;
  wire [SB_W-1:0] entry_d;

  // WRITE-BACK ADDRESS DECODE
  reg [RGV_NWR*NEG-1:0] sb_wb_hot;
  integer port;
  integer eg;
  always @* begin
    sb_wb_hot = {RGV_NWR * NEG{1'b0}};
    for (port = 0; port < RGV_NWR; port = port + 1) begin
      for (eg = 0; eg < NEG; eg = eg + 1) begin
        sb_wb_hot[port*NEG+eg] = wb_valid_i[port] && (wb_addr_i[port*RGV_EGA_W+:RGV_EGA_W] == eg[RGV_EGA_W-1:0]);
      end
    end
  end

  // PER REGISTER VOTE AND UPDATE
  genvar reg_index;
  genvar eg_index;
  generate
    for (reg_index = 0; reg_index < NREG; reg_index = reg_index + 1) begin : g_reg
      localparam integer BASE = reg_index * ENTRY_W;

      wire [PARITY_BIT-1:0] copy_a = copies_i[0*SB_W+BASE+:PARITY_BIT];
      wire [PARITY_BIT-1:0] copy_b = copies_i[1*SB_W+BASE+:PARITY_BIT];
      wire [PARITY_BIT-1:0] copy_c = copies_i[2*SB_W+BASE+:PARITY_BIT];
      wire [PARITY_BIT-1:0] vote = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
      wire [PARITY_BIT-1:0] next_count;

      // A dispatch and the write-backs of one EG in the same cycle all apply.
      // The count stays within 0 to 3, which a correct state never leaves.
      for (eg_index = 0; eg_index < EGS; eg_index = eg_index + 1) begin : g_eg
        localparam integer ADDRESS = reg_index * EGS + eg_index;
        wire [COUNT_W:0] count_up = {1'b0, vote[eg_index*COUNT_W+:COUNT_W]}
            + {{COUNT_W{1'b0}}, ds_valid_i && ds_inc_i[ADDRESS]};

        reg [COUNT_W-1:0] written;
        integer written_port;
        always @* begin
          written = {COUNT_W{1'b0}};
          for (written_port = 0; written_port < RGV_NWR; written_port = written_port + 1) begin
            written = written + {{(COUNT_W - 1) {1'b0}}, sb_wb_hot[written_port*NEG+ADDRESS]};
          end
        end

        wire [COUNT_W:0] count_down = count_up - {1'b0, written};
        wire underflow = count_up < {1'b0, written};
        wire overflow = count_down > COUNT_TOP;
        assign next_count[eg_index*COUNT_W+:COUNT_W] = underflow ? {COUNT_W{1'b0}}
            : overflow ? {COUNT_W{1'b1}} : count_down[COUNT_W-1:0];
      end

      assign entry_d[BASE+:ENTRY_W] = {^next_count, next_count};
    end
  endgenerate

  // STORAGE
  // A trap flush discards every writer, so the copies return to the reset state.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= {SB_W{1'b0}};
    end else if (flush_i) begin
      entry_q <= {SB_W{1'b0}};
    end else begin
      entry_q <= entry_d;
    end
  end

  assign entry_o = entry_q;

endmodule
