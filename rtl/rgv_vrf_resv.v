// Write-port reservations of the register-file arbiter, with the undo-log credit limits.
`include "rgv_widths.vh"

module rgv_vrf_resv #(
    parameter integer NUNIT   = 5,
    parameter integer NWR     = 2,
    parameter integer EGA_W   = 7,
    parameter integer ROB_W   = 3,
    parameter integer UNIT_W  = 3,
    parameter integer DEPTH   = 5,
    parameter integer NEW_W   = 6,
    parameter integer LIMIT_W = `RGV_UL_W + 2,  // two's complement
    parameter integer NLIMIT  = NEW_W - 1
) (
    input wire clk_i,
    input wire rst_ni,
    // writes granted in this cycle
    input wire [NUNIT-1:0] new_write_i,
    input wire [NUNIT*NWR-1:0] new_port_i,  // one-hot port of each granted write
    input wire [NUNIT*EGA_W-1:0] new_addr_i,
    input wire [NUNIT*ROB_W-1:0] new_rob_i,
    input wire [NEW_W-1:0] new_logged_i,  // thermometer: log credits the grants took
    input wire [ROB_W-1:0] rob_head_i,
    // replay and flush
    input wire [NUNIT-1:0] kill_i,
    input wire [NUNIT-1:0] drain_i,  // drop every later write of the unit
    input wire squash_i,
    input wire flush_i,
    output wire busy_o,  // a live reservation remains
    // arbiter lookups
    output wire [NWR*DEPTH-1:0] res_valid_o,
    output wire [NWR*DEPTH*EGA_W-1:0] res_addr_o,
    output wire [NLIMIT*LIMIT_W-1:0] log_limit_o,  // entry k-1: most entries in use that leave k credits
    // reservations falling due in this cycle and in the next
    output wire [NWR-1:0] due_valid_o,
    output wire [NWR*UNIT_W-1:0] due_unit_o,
    output wire [NWR*EGA_W-1:0] due_addr_o,
    output wire [NWR*ROB_W-1:0] due_rob_o,
    output wire [NWR-1:0] next_valid_o,
    output wire [NWR*EGA_W-1:0] next_addr_o
);

  `include "rgv_defines.vh"

  localparam integer RESV_W = $clog2(NWR * DEPTH + 1);

  function automatic integer unit_latency;
    input integer unit;
    begin
      if (unit == RGV_UNIT_MUL) unit_latency = RGV_LAT_MUL;
      else if (unit == RGV_UNIT_RDP) unit_latency = RGV_LAT_RDP;
      else if (unit == RGV_UNIT_LSU) unit_latency = RGV_LAT_LSU;
      else unit_latency = RGV_LAT_ALU;
    end
  endfunction

  // STATE
  reg [NWR*DEPTH-1:0] res_valid_q;
  reg [NWR*DEPTH*UNIT_W-1:0] res_unit_q;
  reg [NWR*DEPTH*EGA_W-1:0] res_addr_q;
  reg [NWR*DEPTH*ROB_W-1:0] res_rob_q;
  reg [NLIMIT*LIMIT_W-1:0] log_limit_q;

  // CANCELLED RESERVATIONS
  // A killed micro-op was granted two cycles ago and a squashed one in the
  // last cycle, so each sits at a fixed entry given by its unit's latency.
  // Entry 0 is never cancelled, because every latency is at least three.
  reg [NWR*DEPTH-1:0] res_live;
  reg cancel;
  integer cancel_port;
  integer cancel_entry;
  integer cancel_unit;

  always @* begin
    for (cancel_port = 0; cancel_port < NWR; cancel_port = cancel_port + 1) begin
      for (cancel_entry = 0; cancel_entry < DEPTH; cancel_entry = cancel_entry + 1) begin
        cancel = flush_i && cancel_entry > 0;
        for (cancel_unit = 0; cancel_unit < NUNIT; cancel_unit = cancel_unit + 1) begin
          if (res_unit_q[(cancel_port*DEPTH+cancel_entry)*UNIT_W+:UNIT_W]
              == cancel_unit[UNIT_W-1:0]) begin
            if (kill_i[cancel_unit] && cancel_entry == unit_latency(cancel_unit) - 2) cancel = 1'b1;
            if (drain_i[cancel_unit] && cancel_entry > 0) cancel = 1'b1;
            if (squash_i && cancel_entry == unit_latency(cancel_unit) - 1) cancel = 1'b1;
          end
        end
        res_live[cancel_port*DEPTH+cancel_entry] = res_valid_q[cancel_port*DEPTH+cancel_entry]
            && !cancel;
      end
    end
  end

  assign busy_o = |res_live;

  // SHIFT AND NEW WRITES
  reg [NWR*DEPTH-1:0] res_valid_d;
  reg [NWR*DEPTH*UNIT_W-1:0] res_unit_d;
  reg [NWR*DEPTH*EGA_W-1:0] res_addr_d;
  reg [NWR*DEPTH*ROB_W-1:0] res_rob_d;
  integer shift_port;
  integer shift_entry;
  integer new_unit;
  integer new_port;
  integer new_entry;

  always @* begin
    res_valid_d = {NWR * DEPTH{1'b0}};
    res_unit_d  = {NWR * DEPTH * UNIT_W{1'b0}};
    res_addr_d  = {NWR * DEPTH * EGA_W{1'b0}};
    res_rob_d   = {NWR * DEPTH * ROB_W{1'b0}};
    new_entry   = 0;
    for (shift_port = 0; shift_port < NWR; shift_port = shift_port + 1) begin
      for (shift_entry = 0; shift_entry < DEPTH - 1; shift_entry = shift_entry + 1) begin
        res_valid_d[shift_port*DEPTH+shift_entry] = res_live[shift_port*DEPTH+shift_entry+1];
        res_unit_d[(shift_port*DEPTH+shift_entry)*UNIT_W+:UNIT_W] =
            res_unit_q[(shift_port*DEPTH+shift_entry+1)*UNIT_W+:UNIT_W];
        res_addr_d[(shift_port*DEPTH+shift_entry)*EGA_W+:EGA_W] =
            res_addr_q[(shift_port*DEPTH+shift_entry+1)*EGA_W+:EGA_W];
        res_rob_d[(shift_port*DEPTH+shift_entry)*ROB_W+:ROB_W] =
            res_rob_q[(shift_port*DEPTH+shift_entry+1)*ROB_W+:ROB_W];
      end
    end
    for (new_unit = 0; new_unit < NUNIT; new_unit = new_unit + 1) begin
      for (new_port = 0; new_port < NWR; new_port = new_port + 1) begin
        if (new_write_i[new_unit] && new_port_i[new_unit*NWR+new_port]) begin
          new_entry = new_port * DEPTH + unit_latency(new_unit) - 1;
          res_valid_d[new_entry] = 1'b1;
          res_unit_d[new_entry*UNIT_W+:UNIT_W] = new_unit[UNIT_W-1:0];
          res_addr_d[new_entry*EGA_W+:EGA_W] = new_addr_i[new_unit*EGA_W+:EGA_W];
          res_rob_d[new_entry*ROB_W+:ROB_W] = new_rob_i[new_unit*ROB_W+:ROB_W];
        end
      end
    end
  end

  // LOG CREDIT LIMITS FOR THE NEXT CYCLE
  // The reserved writes of instructions other than the oldest are counted
  // from the shifted entries, judged against this cycle's head, and from the
  // credits this cycle's grants took. Each limit is the undo-log occupancy up
  // to which k credits remain, so next cycle's credits need one compare
  // against the registered occupancy and no adder. A reservation cancelled in
  // the next cycle is still counted for one cycle, which only withholds a
  // credit.
  reg [RESV_W-1:0] log_resv_shifted;
  reg [RESV_W-1:0] log_resv_new;
  reg [LIMIT_W-1:0] log_limit_base;
  reg [NLIMIT*LIMIT_W-1:0] log_limit_d;
  integer resv_port;
  integer resv_entry;
  integer resv_bit;

  always @* begin
    log_resv_shifted = {RESV_W{1'b0}};
    for (resv_port = 0; resv_port < NWR; resv_port = resv_port + 1) begin
      for (resv_entry = 1; resv_entry < DEPTH; resv_entry = resv_entry + 1) begin
        if (res_live[resv_port*DEPTH+resv_entry]
            && res_rob_q[(resv_port*DEPTH+resv_entry)*ROB_W+:ROB_W] != rob_head_i)
          log_resv_shifted = log_resv_shifted + 1'b1;
      end
    end
    log_resv_new = {RESV_W{1'b0}};
    for (resv_bit = 1; resv_bit < NEW_W; resv_bit = resv_bit + 1) begin
      if (new_logged_i[resv_bit]) log_resv_new = resv_bit[RESV_W-1:0];
    end
    for (resv_bit = 1; resv_bit < NEW_W; resv_bit = resv_bit + 1) begin
      log_limit_base = RGV_UL_DEPTH[LIMIT_W-1:0] - resv_bit[LIMIT_W-1:0]
          - {{(LIMIT_W - RESV_W) {1'b0}}, log_resv_shifted};
      log_limit_d[(resv_bit-1)*LIMIT_W+:LIMIT_W] = log_limit_base
          - {{(LIMIT_W - RESV_W) {1'b0}}, log_resv_new};
    end
  end

  // REGISTERS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= {NWR * DEPTH{1'b0}};
      res_unit_q  <= {NWR * DEPTH * UNIT_W{1'b0}};
      res_addr_q  <= {NWR * DEPTH * EGA_W{1'b0}};
      res_rob_q   <= {NWR * DEPTH * ROB_W{1'b0}};
      for (resv_bit = 1; resv_bit < NEW_W; resv_bit = resv_bit + 1) begin
        log_limit_q[(resv_bit-1)*LIMIT_W+:LIMIT_W] <= RGV_UL_DEPTH[LIMIT_W-1:0]
            - resv_bit[LIMIT_W-1:0];
      end
    end else begin
      res_valid_q <= res_valid_d;
      res_unit_q  <= res_unit_d;
      res_addr_q  <= res_addr_d;
      res_rob_q   <= res_rob_d;
      log_limit_q <= log_limit_d;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_addr_o  = res_addr_q;
  assign log_limit_o = log_limit_q;

  genvar due_port;
  generate
    for (due_port = 0; due_port < NWR; due_port = due_port + 1) begin : g_due
      assign due_valid_o[due_port] = res_valid_q[due_port*DEPTH];
      assign due_unit_o[due_port*UNIT_W+:UNIT_W] = res_unit_q[due_port*DEPTH*UNIT_W+:UNIT_W];
      assign due_addr_o[due_port*EGA_W+:EGA_W] = res_addr_q[due_port*DEPTH*EGA_W+:EGA_W];
      assign due_rob_o[due_port*ROB_W+:ROB_W] = res_rob_q[due_port*DEPTH*ROB_W+:ROB_W];
      assign next_valid_o[due_port] = res_live[due_port*DEPTH+1];
      assign next_addr_o[due_port*EGA_W+:EGA_W] = res_addr_q[(due_port*DEPTH+1)*EGA_W+:EGA_W];
    end
  endgenerate

endmodule
