// Trap stop point of an execution unit: oldest unfinished instruction and its first unwritten element.
`include "rgv_widths.vh"

module rgv_stop (
    input  wire                     clk_i,
    input  wire                     rst_ni,
    input  wire                     flush_i,
    // dispatch
    input  wire                     ds_valid_i,
    input  wire                     ds_work_i,      // the instruction has micro-ops
    input  wire [   `RGV_ROB_W-1:0] ds_rob_i,
    input  wire [`RGV_VSTART_W-1:0] ds_vstart_i,
    input  wire                     ds_zero_i,      // reports element 0 (reductions)
    // instruction held by the sequencer
    input  wire [   `RGV_ROB_W-1:0] held_rob_i,
    input  wire [`RGV_VSTART_W-1:0] held_vstart_i,
    input  wire                     held_zero_i,
    // write-back and completion
    input  wire                     wb_valid_i,
    input  wire [   `RGV_ROB_W-1:0] wb_rob_i,
    input  wire [    `RGV_VL_W-1:0] wb_end_i,       // first element after the written element group
    input  wire                     wbkill_i,
    input  wire                     cpl_valid_i,
    input  wire [   `RGV_ROB_W-1:0] cpl_rob_i,
    output wire                     stop_valid_o,
    output wire [   `RGV_ROB_W-1:0] stop_rob_o,
    output wire [`RGV_VSTART_W-1:0] stop_vstart_o,
    output wire                     stop_frozen_o
);

  `include "rgv_defines.vh"

  localparam integer END_W = RGV_VSTART_W + 1;

  reg                  valid_q;
  reg                  pending_q;  // the held instruction is younger than the reported one
  reg                  frozen_q;  // a write-back was suppressed
  reg                  zero_q;
  reg  [RGV_ROB_W-1:0] rob_q;
  reg  [    END_W-1:0] next_q;

  wire                 own_cpl = valid_q && cpl_valid_i && (cpl_rob_i == rob_q);
  wire                 own_wb = valid_q && wb_valid_i && (wb_rob_i == rob_q);
  wire                 held_cpl = pending_q && cpl_valid_i && (cpl_rob_i == held_rob_i);

  // An instruction without micro-ops has nothing to restart and is never reported.
  wire                 ds_take = ds_valid_i && ds_work_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      pending_q <= 1'b0;
      frozen_q  <= 1'b0;
      zero_q    <= 1'b0;
      rob_q     <= {RGV_ROB_W{1'b0}};
      next_q    <= {END_W{1'b0}};
    end else if (flush_i) begin
      valid_q   <= 1'b0;
      pending_q <= 1'b0;
      frozen_q  <= 1'b0;
    end else if (ds_take && (!valid_q || own_cpl)) begin
      valid_q   <= 1'b1;
      pending_q <= 1'b0;
      frozen_q  <= 1'b0;
      zero_q    <= ds_zero_i;
      rob_q     <= ds_rob_i;
      next_q    <= {1'b0, ds_vstart_i};
    end else if (own_cpl && pending_q) begin
      pending_q <= 1'b0;
      frozen_q  <= 1'b0;
      zero_q    <= held_zero_i;
      rob_q     <= held_rob_i;
      next_q    <= {1'b0, held_vstart_i};
    end else if (own_cpl) begin
      valid_q <= 1'b0;
    end else begin
      // A suppressed write-back holds the stop point there until the trap flushes the unit.
      if (ds_take) pending_q <= 1'b1;
      else if (held_cpl) pending_q <= 1'b0;
      if (own_wb && wbkill_i) frozen_q <= 1'b1;
      else if (own_wb && !frozen_q) next_q <= wb_end_i;
    end
  end

  assign stop_valid_o = valid_q;
  assign stop_rob_o = rob_q;
  assign stop_vstart_o = (zero_q || next_q[END_W-1]) ? {RGV_VSTART_W{zero_q ? 1'b0 : 1'b1}}
                                                      : next_q[RGV_VSTART_W-1:0];
  assign stop_frozen_o = frozen_q;

endmodule
