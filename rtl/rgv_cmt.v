// Commit unit: reorder buffer, in-order responses, saturation and trap reporting.
module rgv_cmt (
    clk_i,
    rst_ni,
    alloc_valid_i,
    alloc_tag_i,
    alloc_unit_i,
    alloc_done_i,
    alloc_trap_i,
    alloc_cause_i,
    alloc_data_i,
    alloc_vstart_i,
    rob_tail_o,
    rob_head_o,
    rob_full_o,
    rob_empty_o,
    cpl_valid_i,
    cpl_rob_i,
    cpl_data_i,
    sat_valid_i,
    sat_rob_i,
    resp_valid_o,
    resp_ready_i,
    resp_tag_o,
    resp_trap_o,
    resp_data_o,
    resp_cause_o,
    resp_vstart_o,
    cmt_valid_o,
    cmt_vxsat_o,
    cmt_trap_o,
    cmt_trap_vstart_o,
    rd_err_single_i,
    rd_err_double_i,
    rd_err_addr_i,
    rd_err_lane_i,
    rd_guard_fail_i,
    sb_fault_i,
    gnt_hold_o,
    busy_o
);

  `include "rgv_defines.vh"

  localparam integer DEPTH = RGV_ROB_DEPTH;
  localparam integer IDX_W = RGV_ROB_W;
  localparam integer PTR_W = RGV_ROB_W + 1;  // index and wrap bit
  localparam integer NU = RGV_NUNIT;
  localparam [NU-1:0] SCALAR_UNITS = 1 << RGV_UNIT_RDP;  // units whose completion carries data

  input wire clk_i;
  input wire rst_ni;

  // allocation
  input wire alloc_valid_i;
  input wire [RGV_TAG_W-1:0] alloc_tag_i;
  input wire [RGV_UNIT_W-1:0] alloc_unit_i;
  input wire alloc_done_i;
  input wire alloc_trap_i;
  input wire [RGV_CAUSE_W-1:0] alloc_cause_i;
  input wire [RGV_XLEN-1:0] alloc_data_i;
  input wire [RGV_VSTART_W-1:0] alloc_vstart_i;
  output wire [IDX_W-1:0] rob_tail_o;
  output wire [IDX_W-1:0] rob_head_o;
  output wire rob_full_o;
  output wire rob_empty_o;

  // completion and saturation
  input wire [NU-1:0] cpl_valid_i;
  input wire [NU*IDX_W-1:0] cpl_rob_i;
  input wire [NU*RGV_XLEN-1:0] cpl_data_i;
  input wire [NU-1:0] sat_valid_i;
  input wire [NU*IDX_W-1:0] sat_rob_i;

  // response
  output wire resp_valid_o;
  input wire resp_ready_i;
  output wire [RGV_TAG_W-1:0] resp_tag_o;
  output wire resp_trap_o;
  output wire [RGV_XLEN-1:0] resp_data_o;
  output wire [RGV_CAUSE_W-1:0] resp_cause_o;
  output wire [RGV_VSTART_W-1:0] resp_vstart_o;

  // commit
  output wire cmt_valid_o;
  output wire cmt_vxsat_o;
  output wire cmt_trap_o;
  output wire [RGV_VSTART_W-1:0] cmt_trap_vstart_o;

  // Replay and the uncorrectable-error traps are not built yet, so the
  // radiation reports are accepted and ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rd_err_single_i;
  input wire rd_err_double_i;
  input wire [RGV_EGA_W-1:0] rd_err_addr_i;
  input wire [1:0] rd_err_lane_i;
  input wire rd_guard_fail_i;
  input wire sb_fault_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire gnt_hold_o;
  output wire busy_o;

  // POINTERS
  reg [PTR_W-1:0] cmt_head_q;
  reg [PTR_W-1:0] cmt_tail_q;

  wire [IDX_W-1:0] cmt_head_idx = cmt_head_q[IDX_W-1:0];
  wire [IDX_W-1:0] cmt_tail_idx = cmt_tail_q[IDX_W-1:0];
  wire cmt_empty = (cmt_head_q == cmt_tail_q);
  wire cmt_full = (cmt_head_idx == cmt_tail_idx) && (cmt_head_q[IDX_W] != cmt_tail_q[IDX_W]);

  wire cmt_alloc = alloc_valid_i && !cmt_full;

  // ENTRY STORAGE
  reg [DEPTH*RGV_TAG_W-1:0] cmt_tag_q;
  reg [DEPTH*RGV_UNIT_W-1:0] cmt_unit_q;
  reg [DEPTH-1:0] cmt_done_q;
  reg [DEPTH-1:0] cmt_trap_q;
  reg [DEPTH-1:0] cmt_sat_q;
  reg [DEPTH*RGV_CAUSE_W-1:0] cmt_cause_q;
  reg [DEPTH*RGV_XLEN-1:0] cmt_data_q;
  reg [DEPTH*RGV_VSTART_W-1:0] cmt_vstart_q;

  // Completions and saturation reports count only from the unit that the entry
  // was allocated to. A late report from a discarded instruction in another
  // unit then cannot mark a reused entry.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire [RGV_UNIT_W-1:0] unit = cmt_unit_q[entry*RGV_UNIT_W+:RGV_UNIT_W];
      wire alloc_here = cmt_alloc && (cmt_tail_idx == entry);

      reg [NU-1:0] cpl_hit;
      reg [NU-1:0] sat_hit;
      reg [RGV_XLEN-1:0] cpl_data;
      integer u;
      always @* begin
        cpl_data = {RGV_XLEN{1'b0}};
        for (u = 0; u < NU; u = u + 1) begin
          cpl_hit[u] = cpl_valid_i[u] && (cpl_rob_i[u*IDX_W+:IDX_W] == entry) && (unit == u[RGV_UNIT_W-1:0]);
          sat_hit[u] = sat_valid_i[u] && (sat_rob_i[u*IDX_W+:IDX_W] == entry) && (unit == u[RGV_UNIT_W-1:0]);
          if (cpl_hit[u] && SCALAR_UNITS[u]) begin
            cpl_data = cpl_data | cpl_data_i[u*RGV_XLEN+:RGV_XLEN];
          end
        end
      end

      wire scalar_hit = |(cpl_hit & SCALAR_UNITS);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cmt_tag_q[entry*RGV_TAG_W+:RGV_TAG_W] <= {RGV_TAG_W{1'b0}};
          cmt_unit_q[entry*RGV_UNIT_W+:RGV_UNIT_W] <= RGV_UNIT_NONE[RGV_UNIT_W-1:0];
          cmt_done_q[entry] <= 1'b0;
          cmt_trap_q[entry] <= 1'b0;
          cmt_sat_q[entry] <= 1'b0;
          cmt_cause_q[entry*RGV_CAUSE_W+:RGV_CAUSE_W] <= {RGV_CAUSE_W{1'b0}};
          cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= {RGV_XLEN{1'b0}};
          cmt_vstart_q[entry*RGV_VSTART_W+:RGV_VSTART_W] <= {RGV_VSTART_W{1'b0}};
        end else if (alloc_here) begin
          cmt_tag_q[entry*RGV_TAG_W+:RGV_TAG_W] <= alloc_tag_i;
          cmt_unit_q[entry*RGV_UNIT_W+:RGV_UNIT_W] <= alloc_unit_i;
          cmt_done_q[entry] <= alloc_done_i;
          cmt_trap_q[entry] <= alloc_trap_i;
          cmt_sat_q[entry] <= 1'b0;
          cmt_cause_q[entry*RGV_CAUSE_W+:RGV_CAUSE_W] <= alloc_trap_i ? alloc_cause_i : {RGV_CAUSE_W{1'b0}};
          cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= alloc_done_i ? alloc_data_i : {RGV_XLEN{1'b0}};
          cmt_vstart_q[entry*RGV_VSTART_W+:RGV_VSTART_W] <= alloc_trap_i ? alloc_vstart_i : {RGV_VSTART_W{1'b0}};
        end else begin
          if (|cpl_hit) begin
            cmt_done_q[entry] <= 1'b1;
          end
          if (scalar_hit) begin
            cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= cpl_data;
          end
          if (|sat_hit) begin
            cmt_sat_q[entry] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // RESPONSE FROM THE OLDEST ENTRY
  assign resp_valid_o = !cmt_empty && cmt_done_q[cmt_head_idx];
  assign resp_tag_o = cmt_tag_q[cmt_head_idx*RGV_TAG_W+:RGV_TAG_W];
  assign resp_trap_o = cmt_trap_q[cmt_head_idx];
  assign resp_data_o = cmt_data_q[cmt_head_idx*RGV_XLEN+:RGV_XLEN];
  assign resp_cause_o = cmt_cause_q[cmt_head_idx*RGV_CAUSE_W+:RGV_CAUSE_W];
  assign resp_vstart_o = cmt_vstart_q[cmt_head_idx*RGV_VSTART_W+:RGV_VSTART_W];

  // COMMIT
  wire cmt_fire = resp_valid_o && resp_ready_i;
  wire cmt_flush = cmt_fire && resp_trap_o;

  assign cmt_valid_o = cmt_fire;
  assign cmt_vxsat_o = cmt_fire && cmt_sat_q[cmt_head_idx];
  assign cmt_trap_o = cmt_flush;
  assign cmt_trap_vstart_o = resp_vstart_o;

  // A trap discards every younger entry, including one allocated in the same cycle.
  wire [PTR_W-1:0] cmt_head_next = cmt_head_q + {{IDX_W{1'b0}}, 1'b1};
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_head_q <= {PTR_W{1'b0}};
      cmt_tail_q <= {PTR_W{1'b0}};
    end else begin
      if (cmt_fire) begin
        cmt_head_q <= cmt_head_next;
      end
      if (cmt_flush) begin
        cmt_tail_q <= cmt_head_next;
      end else if (cmt_alloc) begin
        cmt_tail_q <= cmt_tail_q + {{IDX_W{1'b0}}, 1'b1};
      end
    end
  end

  // STATUS
  assign rob_tail_o = cmt_tail_idx;
  assign rob_head_o = cmt_head_idx;
  assign rob_full_o = cmt_full;
  assign rob_empty_o = cmt_empty;
  assign busy_o = !cmt_empty;

  // No grant hold until replay is built.
  assign gnt_hold_o = 1'b0;

endmodule
