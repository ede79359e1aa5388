// In-flight table of dispatched instructions, their WAR and WAW checks, producer units and the unit choice.
module rgv_issue_hazard (
    clk_i,
    rst_ni,
    flush_i,
    issue_i,
    rob_tail_i,
    cpl_valid_i,
    cpl_rob_i,
    unit_i,
    dst_i,
    src_i,
    ex_busy_i,
    go_o,
    target_o,
    target_index_o,
    prod_units_o
);

  `include "rgv_defines.vh"

  localparam integer NU = RGV_NUNIT;
  localparam [RGV_UNIT_W-1:0] UNIT_NONE = RGV_UNIT_NONE[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU0 = RGV_UNIT_ALU0[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU1 = RGV_UNIT_ALU1[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_LSU = RGV_UNIT_LSU[RGV_UNIT_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire flush_i;

  // dispatch-stage instruction
  input wire issue_i;
  input wire [RGV_ROB_W-1:0] rob_tail_i;
  input wire [RGV_UNIT_W-1:0] unit_i;
  input wire [RGV_NREG-1:0] dst_i;
  input wire [RGV_NREG-1:0] src_i;

  // units
  input wire [RGV_NUNIT-1:0] cpl_valid_i;
  input wire [RGV_NUNIT*RGV_ROB_W-1:0] cpl_rob_i;
  input wire [RGV_NUNIT-1:0] ex_busy_i;

  // unit choice
  output wire go_o;
  output wire [RGV_NUNIT-1:0] target_o;
  output wire [RGV_UNIT_W-1:0] target_index_o;
  output wire [RGV_NUNIT-1:0] prod_units_o;

  function [NU-1:0] unit_onehot;
    input [RGV_UNIT_W-1:0] unit;
    begin
      unit_onehot = (unit <= UNIT_LSU) ? ({{(NU - 1) {1'b0}}, 1'b1} << unit) : {NU{1'b0}};
    end
  endfunction

  // IN-FLIGHT TABLE
  wire [RGV_UNIT_W-1:0] target_index;
  wire [RGV_ROB_DEPTH-1:0] war_hit;
  wire [NU-1:0] waw_unit_hit[0:RGV_ROB_DEPTH];
  wire [NU-1:0] prod_unit_hit[0:RGV_ROB_DEPTH];

  assign waw_unit_hit[0]  = {NU{1'b0}};
  assign prod_unit_hit[0] = {NU{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < RGV_ROB_DEPTH; slot = slot + 1) begin : g_fly
      localparam [RGV_ROB_W-1:0] SLOT_INDEX = slot;
      reg                   valid_q;
      reg  [RGV_UNIT_W-1:0] unit_q;
      reg  [  RGV_NREG-1:0] dst_q;
      reg  [  RGV_NREG-1:0] src_q;
      wire                  set = issue_i && (rob_tail_i == SLOT_INDEX);
      wire [        NU-1:0] done_hit;
      wire                  waw_hit;
      wire                  prod_hit;

      genvar unit;
      for (unit = 0; unit < NU; unit = unit + 1) begin : g_cpl
        assign done_hit[unit] = cpl_valid_i[unit] && (cpl_rob_i[unit*RGV_ROB_W+:RGV_ROB_W] == SLOT_INDEX);
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
          unit_q  <= UNIT_NONE;
          dst_q   <= {RGV_NREG{1'b0}};
          src_q   <= {RGV_NREG{1'b0}};
        end else if (flush_i) begin
          valid_q <= 1'b0;
        end else if (set) begin
          valid_q <= 1'b1;
          unit_q  <= target_index;
          dst_q   <= dst_i;
          src_q   <= src_i;
        end else if (done_hit != {NU{1'b0}}) begin
          valid_q <= 1'b0;
        end
      end

      // hazards against this entry
      assign war_hit[slot] = valid_q && ((src_q & dst_i) != {RGV_NREG{1'b0}});
      assign waw_hit = valid_q && ((dst_q & dst_i) != {RGV_NREG{1'b0}});
      assign prod_hit = valid_q && ((dst_q & src_i) != {RGV_NREG{1'b0}});
      assign waw_unit_hit[slot+1] = waw_unit_hit[slot] | (waw_hit ? unit_onehot(
          unit_q
      ) : {NU{1'b0}});
      assign prod_unit_hit[slot+1] = prod_unit_hit[slot] | (prod_hit ? unit_onehot(
          unit_q
      ) : {NU{1'b0}});
    end
  endgenerate

  wire war = (war_hit != {RGV_ROB_DEPTH{1'b0}});
  wire [NU-1:0] waw_units = waw_unit_hit[RGV_ROB_DEPTH];
  wire [NU-1:0] prod_units = prod_unit_hit[RGV_ROB_DEPTH];

  // UNIT SELECTION
  // An ALU instruction follows an older in-flight writer of its destination to that
  // ALU, since write-backs stay in order only within one unit.
  wire alu = (unit_i == UNIT_ALU0);
  wire [NU-1:0] unit_free = ~ex_busy_i;
  wire alu0_pick = waw_units[RGV_UNIT_ALU0] ? unit_free[RGV_UNIT_ALU0] :
                   (!waw_units[RGV_UNIT_ALU1] && unit_free[RGV_UNIT_ALU0]);
  wire alu1_pick = waw_units[RGV_UNIT_ALU1] ? unit_free[RGV_UNIT_ALU1] :
                   (!waw_units[RGV_UNIT_ALU0] && !unit_free[RGV_UNIT_ALU0] && unit_free[RGV_UNIT_ALU1]);
  wire [NU-1:0] alu_target = {{(NU - 2) {1'b0}}, alu1_pick, alu0_pick};
  wire [NU-1:0] alu_others = ~(unit_onehot(UNIT_ALU0) | unit_onehot(UNIT_ALU1));
  wire alu_waw_block = ((waw_units & alu_others) != {NU{1'b0}}) ||
                       (waw_units[RGV_UNIT_ALU0] && waw_units[RGV_UNIT_ALU1]);

  wire [NU-1:0] own_unit = unit_onehot(unit_i);
  wire [NU-1:0] target = alu ? alu_target : (own_unit & unit_free);
  wire waw_block = alu ? alu_waw_block : ((waw_units & ~own_unit) != {NU{1'b0}});

  assign target_index = target[RGV_UNIT_ALU1] ? UNIT_ALU1 : unit_i;

  assign go_o = !war && !waw_block && (target != {NU{1'b0}});
  assign target_o = target;
  assign target_index_o = target_index;
  assign prod_units_o = prod_units;

endmodule
