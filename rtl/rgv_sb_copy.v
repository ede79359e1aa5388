// One scoreboard copy, which loads the vote of all three copies with the cycle's updates applied.
(* keep_hierarchy = "yes" *)
module rgv_sb_copy #(
    parameter integer NREG = 32,
    parameter integer EGS  = 4
) (
    clk_i,
    rst_ni,
    flush_i,
    copies_i,
    ds_valid_i,
    ds_regs_i,
    ds_clr_i,
    ds_rob_i,
    wb_valid_i,
    wb_addr_i,
    wb_rob_i,
    cpl_valid_i,
    cpl_rob_i,
    entry_o
);

  `include "rgv_defines.vh"

  // ENTRY LAYOUT
  localparam integer TAG_LSB = EGS;
  localparam integer VALID_BIT = EGS + RGV_ROB_W;
  localparam integer PARITY_BIT = VALID_BIT + 1;
  localparam integer ENTRY_W = PARITY_BIT + 1;
  localparam integer SB_W = NREG * ENTRY_W;
  localparam integer NEG = NREG * EGS;
  localparam [0:0] RESET_PARITY = (EGS % 2 == 1) ? 1'b1 : 1'b0;
  localparam [ENTRY_W-1:0] RESET_ENTRY = {RESET_PARITY, 1'b0, {RGV_ROB_W{1'b0}}, {EGS{1'b1}}};

  input wire clk_i;
  input wire rst_ni;
  input wire flush_i;
  // Parity is recomputed after the vote, so the stored parity bits are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3*SB_W-1:0] copies_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ds_valid_i;
  input wire [NREG-1:0] ds_regs_i;
  input wire [NEG-1:0] ds_clr_i;
  input wire [RGV_ROB_W-1:0] ds_rob_i;
  input wire [RGV_NWR-1:0] wb_valid_i;
  input wire [RGV_NWR*RGV_EGA_W-1:0] wb_addr_i;
  input wire [RGV_NWR*RGV_ROB_W-1:0] wb_rob_i;
  input wire [RGV_NUNIT-1:0] cpl_valid_i;
  input wire [RGV_NUNIT*RGV_ROB_W-1:0] cpl_rob_i;
  output wire [SB_W-1:0] entry_o;

  (* keep = "true" *) reg [SB_W-1:0] entry_q;
  wire [SB_W-1:0] entry_d;

  // COMPLETING TAGS
  reg [RGV_ROB_DEPTH-1:0] sb_cpl_tags;
  integer unit;
  always @* begin
    sb_cpl_tags = {RGV_ROB_DEPTH{1'b0}};
    for (unit = 0; unit < RGV_NUNIT; unit = unit + 1) begin
      if (cpl_valid_i[unit]) begin
        sb_cpl_tags[cpl_rob_i[unit*RGV_ROB_W+:RGV_ROB_W]] = 1'b1;
      end
    end
  end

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
  generate
    for (reg_index = 0; reg_index < NREG; reg_index = reg_index + 1) begin : g_reg
      localparam integer BASE = reg_index * ENTRY_W;

      wire [PARITY_BIT-1:0] copy_a = copies_i[0*SB_W+BASE+:PARITY_BIT];
      wire [PARITY_BIT-1:0] copy_b = copies_i[1*SB_W+BASE+:PARITY_BIT];
      wire [PARITY_BIT-1:0] copy_c = copies_i[2*SB_W+BASE+:PARITY_BIT];
      wire [PARITY_BIT-1:0] vote = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);

      wire vote_valid = vote[VALID_BIT];
      wire [RGV_ROB_W-1:0] vote_tag = vote[TAG_LSB+:RGV_ROB_W];
      wire [EGS-1:0] vote_ready = vote[0+:EGS];

      // write-back to an EG of this register by its current writer
      reg [EGS-1:0] wb_set;
      integer port_index;
      always @* begin
        wb_set = {EGS{1'b0}};
        for (port_index = 0; port_index < RGV_NWR; port_index = port_index + 1) begin
          if (vote_valid && (wb_rob_i[port_index*RGV_ROB_W+:RGV_ROB_W] == vote_tag)) begin
            wb_set = wb_set | sb_wb_hot[port_index*NEG+reg_index*EGS+:EGS];
          end
        end
      end

      wire cpl_hit = vote_valid && sb_cpl_tags[vote_tag];

      // A dispatch that tags the register wins: the old writer's write-back or
      // completion in the same cycle sets no ready bit that it has just cleared.
      wire ds_hit = ds_valid_i && ds_regs_i[reg_index];
      wire [EGS-1:0] ds_clear = {EGS{ds_valid_i}} & ds_clr_i[reg_index*EGS+:EGS];
      wire [EGS-1:0] set_ready = {EGS{!ds_hit}} & (wb_set | {EGS{cpl_hit}});

      wire [EGS-1:0] next_ready = (vote_ready | set_ready) & ~ds_clear;
      wire next_valid = ds_hit || (vote_valid && !cpl_hit);
      wire [RGV_ROB_W-1:0] next_tag = ds_hit ? ds_rob_i : vote_tag;
      wire next_parity = ^{next_valid, next_tag, next_ready};

      assign entry_d[BASE+:ENTRY_W] = {next_parity, next_valid, next_tag, next_ready};
    end
  endgenerate

  // STORAGE
  // A trap flush discards every writer, so the copies return to the reset state.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= {NREG{RESET_ENTRY}};
    end else if (flush_i) begin
      entry_q <= {NREG{RESET_ENTRY}};
    end else begin
      entry_q <= entry_d;
    end
  end

  assign entry_o = entry_q;

endmodule
