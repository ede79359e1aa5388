// Commit unit: reorder buffer, in-order responses, saturation, the trap sequence and the undo log.
`include "rgv_widths.vh"

module rgv_cmt #(
    parameter integer OLD_W = `RGV_LANES * `RGV_WORD_W
) (
    input wire clk_i,
    input wire rst_ni,
    // allocation
    input wire alloc_valid_i,
    input wire [`RGV_TAG_W-1:0] alloc_tag_i,
    input wire [`RGV_UNIT_W-1:0] alloc_unit_i,
    input wire alloc_done_i,
    input wire alloc_trap_i,
    input wire [`RGV_CAUSE_W-1:0] alloc_cause_i,
    input wire [`RGV_XLEN-1:0] alloc_data_i,
    input wire [`RGV_VSTART_W-1:0] alloc_vstart_i,
    input wire [`RGV_VTYPE_W-1:0] alloc_vtype_i,
    input wire [`RGV_VL_W-1:0] alloc_vl_i,
    output wire [`RGV_ROB_W-1:0] rob_tail_o,
    output wire [`RGV_ROB_W-1:0] rob_head_o,
    output wire rob_full_o,
    output wire rob_empty_o,
    // completion and saturation
    input wire [`RGV_NUNIT-1:0] cpl_valid_i,
    input wire [`RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    input wire [`RGV_NUNIT*`RGV_XLEN-1:0] cpl_data_i,
    input wire cpl_trap_i,  // load-store slot only
    input wire [`RGV_CAUSE_W-1:0] cpl_cause_i,
    input wire [`RGV_VSTART_W-1:0] cpl_vstart_i,
    input wire [`RGV_NUNIT-1:0] sat_valid_i,
    input wire [`RGV_NUNIT*`RGV_ROB_W-1:0] sat_rob_i,
    // response
    output wire resp_valid_o,
    input wire resp_ready_i,
    output wire [`RGV_TAG_W-1:0] resp_tag_o,
    output wire resp_trap_o,
    output wire [`RGV_XLEN-1:0] resp_data_o,
    output wire [`RGV_CAUSE_W-1:0] resp_cause_o,
    output wire [`RGV_VSTART_W-1:0] resp_vstart_o,
    // commit and CSR restore
    output wire cmt_valid_o,
    output wire cmt_vxsat_o,
    output wire cmt_trap_o,
    output wire [`RGV_VSTART_W-1:0] cmt_trap_vstart_o,
    output wire [`RGV_VTYPE_W-1:0] cmt_trap_vtype_o,
    output wire [`RGV_VL_W-1:0] cmt_trap_vl_o,
    output wire cmt_restore_o,
    output wire cmt_err_o,
    // radiation reports and trap control
    input wire err_valid_i,
    input wire [`RGV_XLEN-1:0] err_tval_i,
    input wire sb_fault_i,
    input wire vrf_idle_i,
    input wire [`RGV_NUNIT-1:0] stop_valid_i,
    input wire [`RGV_NUNIT*`RGV_ROB_W-1:0] stop_rob_i,
    input wire [`RGV_NUNIT*`RGV_VSTART_W-1:0] stop_vstart_i,
    output wire trap_hold_o,
    output wire flush_o,
    output wire fault_held_o,  // an entry completed with a memory fault and has not trapped
    // undo log
    input wire [`RGV_NWR-1:0] wr_valid_i,
    input wire [`RGV_NWR*`RGV_EGA_W-1:0] wr_addr_i,
    input wire [`RGV_NWR*`RGV_ROB_W-1:0] wr_rob_i,
    input wire [`RGV_NWR*OLD_W-1:0] wr_old_i,
    output wire [`RGV_UL_W-1:0] ul_used_o,
    output wire [`RGV_NWR-1:0] ul_restore_o,
    output wire [`RGV_NWR*`RGV_EGA_W-1:0] ul_restore_addr_o,
    output wire [`RGV_NWR*OLD_W-1:0] ul_restore_old_o,
    output wire busy_o
);

  `include "rgv_defines.vh"

  localparam integer DEPTH = RGV_ROB_DEPTH;
  localparam integer IDX_W = RGV_ROB_W;
  localparam integer PTR_W = RGV_ROB_W + 1;  // index and wrap bit
  localparam integer NU = RGV_NUNIT;
  localparam integer NWR = RGV_NWR;
  localparam integer VTYPE_W = RGV_VTYPE_W;
  localparam [NU-1:0] SCALAR_UNITS = 1 << RGV_UNIT_RDP;  // units whose completion carries data
  localparam [NU-1:0] FAULT_UNITS = 1 << RGV_UNIT_LSU;  // units whose completion can carry a fault
  localparam [RGV_XLEN-1:0] CTRL_TVAL = {RGV_XLEN{1'b0}};

  // POINTERS
  reg [PTR_W-1:0] cmt_head_q;
  reg [PTR_W-1:0] cmt_tail_q;

  wire [IDX_W-1:0] cmt_head_idx = cmt_head_q[IDX_W-1:0];
  wire [IDX_W-1:0] cmt_tail_idx = cmt_tail_q[IDX_W-1:0];
  wire cmt_empty = (cmt_head_q == cmt_tail_q);
  wire cmt_full = (cmt_head_idx == cmt_tail_idx) && (cmt_head_q[IDX_W] != cmt_tail_q[IDX_W]);

  wire cmt_alloc = alloc_valid_i && !cmt_full;

  // TRAP STATE
  reg cmt_err_q;  // an internal error waits for its trap
  reg [RGV_CAUSE_W-1:0] cmt_err_cause_q;
  reg [RGV_XLEN-1:0] cmt_err_tval_q;
  reg cmt_taken_q;  // the head's trap is decided and its response not yet taken
  reg cmt_undo_q;  // flush done, undo log not yet written back
  reg cmt_restore_go_q;  // undo log write-back started
  reg cmt_pulse_q;  // flush and CSR restore
  reg [IDX_W-1:0] cmt_trap_rob_q;
  reg [RGV_VSTART_W-1:0] cmt_trap_vstart_q;
  reg [VTYPE_W-1:0] cmt_trap_vtype_q;
  reg [RGV_VL_W-1:0] cmt_trap_vl_q;

  wire cmt_quiet = !cmt_taken_q && !cmt_undo_q;

  // An error that finds the ROB empty waits for the next allocation, which the
  // issue unit sends without a unit, and traps there.
  wire cmt_held = cmt_err_q && cmt_quiet && cmt_empty;
  wire cmt_convert = cmt_held && cmt_alloc;

  // ENTRY STORAGE
  reg [DEPTH*RGV_TAG_W-1:0] cmt_tag_q;
  reg [DEPTH*RGV_UNIT_W-1:0] cmt_unit_q;
  reg [DEPTH-1:0] cmt_done_q;
  reg [DEPTH-1:0] cmt_trap_q;
  reg [DEPTH-1:0] cmt_sat_q;
  reg [DEPTH*RGV_CAUSE_W-1:0] cmt_cause_q;
  reg [DEPTH*RGV_XLEN-1:0] cmt_data_q;
  reg [DEPTH*RGV_VSTART_W-1:0] cmt_vstart_q;
  reg [DEPTH*VTYPE_W-1:0] cmt_vtype_q;
  reg [DEPTH*RGV_VL_W-1:0] cmt_vl_q;

  // HEAD ENTRY
  wire [RGV_UNIT_W-1:0] head_unit = cmt_unit_q[cmt_head_idx*RGV_UNIT_W+:RGV_UNIT_W];
  wire head_done = !cmt_empty && cmt_done_q[cmt_head_idx];
  wire head_trap = cmt_trap_q[cmt_head_idx];

  // the head's unit holds it with writes left, so it can be stopped here
  reg head_stop;
  reg head_cpl;
  reg [RGV_VSTART_W-1:0] head_stop_vstart;
  integer u;
  always @* begin
    head_stop = 1'b0;
    head_cpl = 1'b0;
    head_stop_vstart = {RGV_VSTART_W{1'b0}};
    for (u = 0; u < NU; u = u + 1) begin
      if (head_unit == u[RGV_UNIT_W-1:0]) begin
        head_stop = stop_valid_i[u] && (stop_rob_i[u*IDX_W+:IDX_W] == cmt_head_idx);
        head_cpl = cpl_valid_i[u] && (cpl_rob_i[u*IDX_W+:IDX_W] == cmt_head_idx);
        head_stop_vstart = stop_vstart_i[u*RGV_VSTART_W+:RGV_VSTART_W];
      end
    end
  end

  // TRAP DECISION
  // A head that already carries a trap takes it. With an internal error
  // pending, a complete head commits normally and the first unfinished head
  // traps once the register file is idle and its unit holds it.
  wire take_own = cmt_quiet && head_done && head_trap;
  wire take_err = cmt_quiet && cmt_err_q && !cmt_empty && !cmt_done_q[cmt_head_idx] &&
                  vrf_idle_i && head_stop && !head_cpl;
  wire take = take_own || take_err;

  wire [DEPTH-1:0] entry_fault;  // the entry completes with a memory fault

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [IDX_W-1:0] INDEX = entry;
      wire [RGV_UNIT_W-1:0] unit = cmt_unit_q[entry*RGV_UNIT_W+:RGV_UNIT_W];
      wire alloc_here = cmt_alloc && (cmt_tail_idx == INDEX);
      wire stop_here = take_err && (cmt_head_idx == INDEX);

      // Completions and saturation reports count only from the unit that the
      // entry was allocated to, so a late report from a discarded instruction
      // in another unit cannot mark a reused entry.
      reg [NU-1:0] cpl_hit;
      reg [NU-1:0] sat_hit;
      reg [RGV_XLEN-1:0] cpl_data;
      integer unit_index;
      always @* begin
        cpl_data = {RGV_XLEN{1'b0}};
        for (unit_index = 0; unit_index < NU; unit_index = unit_index + 1) begin
          cpl_hit[unit_index] = cpl_valid_i[unit_index] &&
              (cpl_rob_i[unit_index*IDX_W+:IDX_W] == INDEX) && (unit == unit_index[RGV_UNIT_W-1:0]);
          sat_hit[unit_index] = sat_valid_i[unit_index] &&
              (sat_rob_i[unit_index*IDX_W+:IDX_W] == INDEX) && (unit == unit_index[RGV_UNIT_W-1:0]);
          if (cpl_hit[unit_index] && (SCALAR_UNITS[unit_index] || FAULT_UNITS[unit_index])) begin
            cpl_data = cpl_data | cpl_data_i[unit_index*RGV_XLEN+:RGV_XLEN];
          end
        end
      end

      wire open = !cmt_done_q[entry];
      wire cpl_any = open && (cpl_hit != {NU{1'b0}});
      wire cpl_fault = cpl_any && ((cpl_hit & FAULT_UNITS) != {NU{1'b0}}) && cpl_trap_i;
      wire cpl_scalar = cpl_any && ((cpl_hit & SCALAR_UNITS) != {NU{1'b0}});

      assign entry_fault[entry] = cpl_fault;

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
          cmt_vtype_q[entry*VTYPE_W+:VTYPE_W] <= {VTYPE_W{1'b0}};
          cmt_vl_q[entry*RGV_VL_W+:RGV_VL_W] <= {RGV_VL_W{1'b0}};
        end else if (alloc_here && cmt_convert) begin
          cmt_tag_q[entry*RGV_TAG_W+:RGV_TAG_W] <= alloc_tag_i;
          cmt_unit_q[entry*RGV_UNIT_W+:RGV_UNIT_W] <= RGV_UNIT_NONE[RGV_UNIT_W-1:0];
          cmt_done_q[entry] <= 1'b1;
          cmt_trap_q[entry] <= 1'b1;
          cmt_sat_q[entry] <= 1'b0;
          cmt_cause_q[entry*RGV_CAUSE_W+:RGV_CAUSE_W] <= cmt_err_cause_q;
          cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= cmt_err_tval_q;
          cmt_vstart_q[entry*RGV_VSTART_W+:RGV_VSTART_W] <= alloc_vstart_i;
          cmt_vtype_q[entry*VTYPE_W+:VTYPE_W] <= alloc_vtype_i;
          cmt_vl_q[entry*RGV_VL_W+:RGV_VL_W] <= alloc_vl_i;
        end else if (alloc_here) begin
          cmt_tag_q[entry*RGV_TAG_W+:RGV_TAG_W] <= alloc_tag_i;
          cmt_unit_q[entry*RGV_UNIT_W+:RGV_UNIT_W] <= alloc_unit_i;
          cmt_done_q[entry] <= alloc_done_i;
          cmt_trap_q[entry] <= alloc_trap_i;
          cmt_sat_q[entry] <= 1'b0;
          cmt_cause_q[entry*RGV_CAUSE_W+:RGV_CAUSE_W] <= alloc_trap_i ? alloc_cause_i : {RGV_CAUSE_W{1'b0}};
          cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= alloc_done_i ? alloc_data_i : {RGV_XLEN{1'b0}};
          cmt_vstart_q[entry*RGV_VSTART_W+:RGV_VSTART_W] <= alloc_trap_i ? alloc_vstart_i : {RGV_VSTART_W{1'b0}};
          cmt_vtype_q[entry*VTYPE_W+:VTYPE_W] <= alloc_vtype_i;
          cmt_vl_q[entry*RGV_VL_W+:RGV_VL_W] <= alloc_vl_i;
        end else if (stop_here) begin
          cmt_done_q[entry] <= 1'b1;
          cmt_trap_q[entry] <= 1'b1;
          cmt_cause_q[entry*RGV_CAUSE_W+:RGV_CAUSE_W] <= cmt_err_cause_q;
          cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= cmt_err_tval_q;
          cmt_vstart_q[entry*RGV_VSTART_W+:RGV_VSTART_W] <= head_stop_vstart;
          if (|sat_hit) begin
            cmt_sat_q[entry] <= 1'b1;
          end
        end else begin
          if (cpl_any) begin
            cmt_done_q[entry] <= 1'b1;
          end
          if (cpl_fault) begin
            cmt_trap_q[entry] <= 1'b1;
            cmt_cause_q[entry*RGV_CAUSE_W+:RGV_CAUSE_W] <= cpl_cause_i;
            cmt_vstart_q[entry*RGV_VSTART_W+:RGV_VSTART_W] <= cpl_vstart_i;
          end
          if (cpl_scalar || cpl_fault) begin
            cmt_data_q[entry*RGV_XLEN+:RGV_XLEN] <= cpl_data;
          end
          if (|sat_hit) begin
            cmt_sat_q[entry] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // HELD MEMORY FAULT
  // Every younger instruction is flushed by the fault's own trap, so dispatch stops
  // until the flush.
  reg fault_held_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_held_q <= 1'b0;
    end else if (cmt_pulse_q) begin
      fault_held_q <= 1'b0;
    end else if (entry_fault != {DEPTH{1'b0}}) begin
      fault_held_q <= 1'b1;
    end
  end

  assign fault_held_o = fault_held_q;

  // RESPONSE FROM THE OLDEST ENTRY
  // A trap response waits until its flush has been issued, so the issue port
  // is already closed when the scalar core can take it.
  assign resp_valid_o = head_done && (!head_trap || cmt_taken_q);
  assign resp_tag_o = cmt_tag_q[cmt_head_idx*RGV_TAG_W+:RGV_TAG_W];
  assign resp_trap_o = head_trap;
  assign resp_data_o = cmt_data_q[cmt_head_idx*RGV_XLEN+:RGV_XLEN];
  assign resp_cause_o = cmt_cause_q[cmt_head_idx*RGV_CAUSE_W+:RGV_CAUSE_W];
  assign resp_vstart_o = cmt_vstart_q[cmt_head_idx*RGV_VSTART_W+:RGV_VSTART_W];

  // COMMIT
  wire cmt_fire = resp_valid_o && resp_ready_i;

  assign cmt_valid_o = cmt_fire;
  assign cmt_vxsat_o = cmt_fire && cmt_sat_q[cmt_head_idx];

  // A trap keeps only the trapping entry, and drops an entry allocated in the
  // same cycle.
  wire [PTR_W-1:0] cmt_head_next = cmt_head_q + {{IDX_W{1'b0}}, 1'b1};
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_head_q <= {PTR_W{1'b0}};
      cmt_tail_q <= {PTR_W{1'b0}};
    end else begin
      if (cmt_fire) begin
        cmt_head_q <= cmt_head_next;
      end
      if (take) begin
        cmt_tail_q <= cmt_head_next;
      end else if (cmt_alloc) begin
        cmt_tail_q <= cmt_tail_q + {{IDX_W{1'b0}}, 1'b1};
      end
    end
  end

  // ERROR LATCH
  // The first error is kept while one is pending. Cause 24 wins over cause 25
  // in the same cycle.
  wire err_new = err_valid_i || sb_fault_i;
  wire err_used = take_err || cmt_convert;
  wire err_load = err_new && (!cmt_err_q || err_used);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_err_q <= 1'b0;
      cmt_err_cause_q <= {RGV_CAUSE_W{1'b0}};
      cmt_err_tval_q <= {RGV_XLEN{1'b0}};
    end else begin
      cmt_err_q <= (cmt_err_q && !err_used) || err_new;
      if (err_load) begin
        cmt_err_cause_q <= err_valid_i ? RGV_CAUSE_VRF_UNCORRECTABLE : RGV_CAUSE_CTRL_UNCORRECTABLE;
        cmt_err_tval_q <= err_valid_i ? err_tval_i : CTRL_TVAL;
      end
    end
  end

  // TRAP SEQUENCE
  // The write-back of the undo log starts once no write is left in the
  // register-file pipeline, and the log is then complete.
  wire ul_last;
  wire restore_start = cmt_undo_q && !cmt_restore_go_q && !cmt_pulse_q && vrf_idle_i &&
                       (wr_valid_i == {NWR{1'b0}});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_taken_q <= 1'b0;
      cmt_undo_q <= 1'b0;
      cmt_restore_go_q <= 1'b0;
      cmt_pulse_q <= 1'b0;
      cmt_trap_rob_q <= {IDX_W{1'b0}};
      cmt_trap_vstart_q <= {RGV_VSTART_W{1'b0}};
      cmt_trap_vtype_q <= {VTYPE_W{1'b0}};
      cmt_trap_vl_q <= {RGV_VL_W{1'b0}};
    end else begin
      cmt_pulse_q <= take;
      if (take) begin
        cmt_taken_q <= 1'b1;
        cmt_undo_q <= 1'b1;
        cmt_restore_go_q <= 1'b0;
        cmt_trap_rob_q <= cmt_head_idx;
        cmt_trap_vstart_q <= take_err ? head_stop_vstart :
                             cmt_vstart_q[cmt_head_idx*RGV_VSTART_W+:RGV_VSTART_W];
        cmt_trap_vtype_q <= cmt_vtype_q[cmt_head_idx*VTYPE_W+:VTYPE_W];
        cmt_trap_vl_q <= cmt_vl_q[cmt_head_idx*RGV_VL_W+:RGV_VL_W];
      end else begin
        if (cmt_fire && head_trap) begin
          cmt_taken_q <= 1'b0;
        end
        if (restore_start) begin
          cmt_restore_go_q <= 1'b1;
        end
        if (ul_last) begin
          cmt_undo_q <= 1'b0;
          cmt_restore_go_q <= 1'b0;
        end
      end
    end
  end

  assign flush_o = cmt_pulse_q;
  assign cmt_trap_o = cmt_pulse_q;
  assign cmt_trap_vstart_o = cmt_trap_vstart_q;
  assign cmt_trap_vtype_o = cmt_trap_vtype_q;
  assign cmt_trap_vl_o = cmt_trap_vl_q;
  assign cmt_restore_o = cmt_taken_q || cmt_undo_q;
  assign cmt_err_o = cmt_err_q;

  // Grants stop in the cycle an error is reported, ahead of the latch.
  assign trap_hold_o = cmt_err_q || cmt_undo_q || err_valid_i || sb_fault_i;

  // UNDO LOG
  // During a trap the trapping entry stays the oldest for the log, also after
  // its response has been taken.
  wire [IDX_W-1:0] ul_head = cmt_undo_q ? cmt_trap_rob_q : cmt_head_idx;

  rgv_undo u_undo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_i         (ul_head),
      .wr_valid_i     (wr_valid_i),
      .wr_addr_i      (wr_addr_i),
      .wr_rob_i       (wr_rob_i),
      .wr_old_i       (wr_old_i),
      .used_o         (ul_used_o),
      .restore_start_i(restore_start),
      .restore_last_o (ul_last),
      .restore_o      (ul_restore_o),
      .restore_addr_o (ul_restore_addr_o),
      .restore_old_o  (ul_restore_old_o)
  );

  // STATUS
  assign rob_tail_o = cmt_tail_idx;
  assign rob_head_o = cmt_head_idx;
  assign rob_full_o = cmt_full;
  assign rob_empty_o = cmt_empty;
  assign busy_o = !cmt_empty;

endmodule
