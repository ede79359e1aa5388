// Issue and configuration unit: dispatch, vector CSRs, vset, illegal instructions and register hazards.
module rgv_issue (
    clk_i,
    rst_ni,
    issue_valid_i,
    issue_ready_o,
    issue_insn_i,
    issue_rs1_i,
    issue_rs2_i,
    issue_tag_i,
    ds_valid_o,
    ex_busy_i,
    ds_op_o,
    ds_masked_o,
    ds_opnd_o,
    ds_wide_vs2_o,
    ds_vd_o,
    ds_vs1_o,
    ds_vs2_o,
    ds_scalar_o,
    ds_rs2_o,
    ds_sew_o,
    ds_lmul_o,
    ds_vl_o,
    ds_vstart_o,
    ds_vxrm_o,
    ds_rob_o,
    ds_chk_o,
    ds_prod_o,
    ds_mop_o,
    ds_eew_o,
    alloc_valid_o,
    alloc_tag_o,
    alloc_unit_o,
    alloc_done_o,
    alloc_trap_o,
    alloc_cause_o,
    alloc_data_o,
    alloc_vstart_o,
    alloc_vtype_o,
    alloc_vl_o,
    rob_tail_i,
    rob_full_i,
    rob_empty_i,
    sb_ds_valid_o,
    sb_ds_regs_o,
    sb_ds_clr_o,
    sb_busy_i,
    sb_tag_i,
    cpl_valid_i,
    cpl_rob_i,
    cmt_valid_i,
    cmt_vxsat_i,
    cmt_trap_i,
    cmt_trap_vstart_i,
    cmt_trap_vtype_i,
    cmt_trap_vl_i,
    cmt_restore_i,
    cmt_err_i,
    flush_i,
    vrf_clear_busy_i,
    iq_busy_o
);

  `include "rgv_defines.vh"

  localparam integer NU = RGV_NUNIT;
  localparam [RGV_UNIT_W-1:0] UNIT_NONE = RGV_UNIT_NONE[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU0 = RGV_UNIT_ALU0[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_ALU1 = RGV_UNIT_ALU1[RGV_UNIT_W-1:0];
  localparam [RGV_UNIT_W-1:0] UNIT_LSU = RGV_UNIT_LSU[RGV_UNIT_W-1:0];
  localparam [RGV_XLEN-1:0] VLENB = RGV_VLEN / 8;

  input wire clk_i;
  input wire rst_ni;

  // issue port
  input wire issue_valid_i;
  output wire issue_ready_o;
  input wire [RGV_INSN_W-1:0] issue_insn_i;
  input wire [RGV_XLEN-1:0] issue_rs1_i;
  input wire [RGV_XLEN-1:0] issue_rs2_i;
  input wire [RGV_TAG_W-1:0] issue_tag_i;

  // dispatch bus
  output wire [RGV_NUNIT-1:0] ds_valid_o;
  input wire [RGV_NUNIT-1:0] ex_busy_i;
  output wire [RGV_OP_W-1:0] ds_op_o;
  output wire ds_masked_o;
  output wire [RGV_OPND_W-1:0] ds_opnd_o;
  output wire ds_wide_vs2_o;
  output wire [RGV_REG_W-1:0] ds_vd_o;
  output wire [RGV_REG_W-1:0] ds_vs1_o;
  output wire [RGV_REG_W-1:0] ds_vs2_o;
  output wire [RGV_XLEN-1:0] ds_scalar_o;
  output wire [RGV_XLEN-1:0] ds_rs2_o;
  output wire [RGV_SEW_W-1:0] ds_sew_o;
  output wire [RGV_LMUL_W-1:0] ds_lmul_o;
  output wire [RGV_VL_W-1:0] ds_vl_o;
  output wire [RGV_VSTART_W-1:0] ds_vstart_o;
  output wire [RGV_VXRM_W-1:0] ds_vxrm_o;
  output wire [RGV_ROB_W-1:0] ds_rob_o;
  output wire [RGV_CHK_W-1:0] ds_chk_o;
  output wire [RGV_NUNIT-1:0] ds_prod_o;
  output wire [RGV_MOP_W-1:0] ds_mop_o;
  output wire [RGV_EEW_W-1:0] ds_eew_o;

  // ROB allocation
  output wire alloc_valid_o;
  output wire [RGV_TAG_W-1:0] alloc_tag_o;
  output wire [RGV_UNIT_W-1:0] alloc_unit_o;
  output wire alloc_done_o;
  output wire alloc_trap_o;
  output wire [RGV_CAUSE_W-1:0] alloc_cause_o;
  output wire [RGV_XLEN-1:0] alloc_data_o;
  output wire [RGV_VSTART_W-1:0] alloc_vstart_o;
  output wire [RGV_VTYPE_W-1:0] alloc_vtype_o;
  output wire [RGV_VL_W-1:0] alloc_vl_o;
  input wire [RGV_ROB_W-1:0] rob_tail_i;
  input wire rob_full_i;
  input wire rob_empty_i;

  // scoreboard
  output wire sb_ds_valid_o;
  output wire [RGV_NREG-1:0] sb_ds_regs_o;
  output wire [RGV_NEG-1:0] sb_ds_clr_o;
  input wire [RGV_NREG-1:0] sb_busy_i;
  input wire [RGV_NREG*RGV_ROB_W-1:0] sb_tag_i;

  // completion, commit and traps
  input wire [RGV_NUNIT-1:0] cpl_valid_i;
  input wire [RGV_NUNIT*RGV_ROB_W-1:0] cpl_rob_i;
  input wire cmt_valid_i;
  input wire cmt_vxsat_i;
  input wire cmt_trap_i;
  input wire [RGV_VSTART_W-1:0] cmt_trap_vstart_i;
  input wire [RGV_VTYPE_W-1:0] cmt_trap_vtype_i;
  input wire [RGV_VL_W-1:0] cmt_trap_vl_i;
  input wire cmt_restore_i;
  input wire cmt_err_i;
  input wire flush_i;

  input wire vrf_clear_busy_i;
  output wire iq_busy_o;

  function [NU-1:0] unit_onehot;
    input [RGV_UNIT_W-1:0] unit;
    begin
      unit_onehot = (unit <= UNIT_LSU) ? ({{(NU - 1) {1'b0}}, 1'b1} << unit) : {NU{1'b0}};
    end
  endfunction

  // QUEUE AND DISPATCH REGISTER
  wire                  ds_fire;
  wire                  ds_issue;
  wire [RGV_UNIT_W-1:0] target_index;
  wire                  ds_valid;
  wire [          31:0] ds_insn;
  wire [          31:0] ds_scalar;
  wire [          31:0] ds_rs2;
  wire [ RGV_TAG_W-1:0] ds_tag;
  wire                  ds_pre_illegal;
  wire [RGV_UNIT_W-1:0] ds_unit;
  wire [  RGV_OP_W-1:0] ds_op;
  wire [           1:0] ds_opnd;
  wire                  ds_vset;
  wire                  ds_csr;
  wire                  ds_uses_vs1;
  wire                  ds_uses_vs2;
  wire                  ds_reads_vd;
  wire                  ds_writes_vd;
  wire                  ds_wide_d;
  wire                  ds_wide_vs2;
  wire                  ds_mask_d;
  wire                  ds_single_d;
  wire                  ds_single_vs1;
  wire                  ds_single_vs2;
  wire                  ds_red;
  wire                  ds_slideup;
  wire                  ds_mem;
  wire [           1:0] ds_mop;
  wire [           1:0] ds_eew;
  wire                  ds_csr_sync;
  wire                  ds_csr_write;
  wire                  ds_vset_keep;
  wire                  ds_vset_max;

  rgv_iq u_iq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid_i),
      .issue_ready_o   (issue_ready_o),
      .issue_insn_i    (issue_insn_i),
      .issue_rs1_i     (issue_rs1_i),
      .issue_rs2_i     (issue_rs2_i),
      .issue_tag_i     (issue_tag_i),
      .vrf_clear_busy_i(vrf_clear_busy_i),
      .hold_i          (cmt_restore_i),
      .flush_i         (flush_i),
      .ds_fire_i       (ds_fire),
      .ds_valid_o      (ds_valid),
      .ds_insn_o       (ds_insn),
      .ds_scalar_o     (ds_scalar),
      .ds_rs2_o        (ds_rs2),
      .ds_tag_o        (ds_tag),
      .ds_illegal_o    (ds_pre_illegal),
      .ds_unit_o       (ds_unit),
      .ds_op_o         (ds_op),
      .ds_opnd_o       (ds_opnd),
      .ds_vset_o       (ds_vset),
      .ds_csr_o        (ds_csr),
      .ds_uses_vs1_o   (ds_uses_vs1),
      .ds_uses_vs2_o   (ds_uses_vs2),
      .ds_reads_vd_o   (ds_reads_vd),
      .ds_writes_vd_o  (ds_writes_vd),
      .ds_wide_d_o     (ds_wide_d),
      .ds_wide_vs2_o   (ds_wide_vs2),
      .ds_mask_d_o     (ds_mask_d),
      .ds_single_d_o   (ds_single_d),
      .ds_single_vs1_o (ds_single_vs1),
      .ds_single_vs2_o (ds_single_vs2),
      .ds_red_o        (ds_red),
      .ds_slideup_o    (ds_slideup),
      .ds_mem_o        (ds_mem),
      .ds_mop_o        (ds_mop),
      .ds_eew_o        (ds_eew),
      .ds_csr_sync_o   (ds_csr_sync),
      .ds_csr_write_o  (ds_csr_write),
      .ds_vset_keep_o  (ds_vset_keep),
      .ds_vset_max_o   (ds_vset_max),
      .iq_busy_o       (iq_busy_o)
  );

  // VECTOR STATE
  reg                     vill_q;
  reg  [             7:0] vtype_q;  // vma, vta, vsew, vlmul
  reg  [    RGV_VL_W-1:0] vl_q;
  reg  [RGV_VSTART_W-1:0] vstart_q;
  reg  [             1:0] vxrm_q;
  reg                     vxsat_q;
  reg                     stop_q;

  wire [             1:0] cur_sew = vtype_q[4:3];
  wire [             1:0] cur_lmul = vtype_q[1:0];

  // DISPATCH-STAGE DECODE
  wire                    dec_illegal;
  wire [    RGV_NREG-1:0] dst_regs;
  wire [    RGV_NREG-1:0] src_regs;
  wire [             3:0] dec_chk;
  wire [     RGV_NEG-1:0] dec_clr;

  rgv_issue_dec u_dec (
      .masked_i    (!ds_insn[25]),
      .vd_i        (ds_insn[11:7]),
      .vs1_i       (ds_insn[19:15]),
      .vs2_i       (ds_insn[24:20]),
      .uses_vs1_i  (ds_uses_vs1),
      .uses_vs2_i  (ds_uses_vs2),
      .reads_vd_i  (ds_reads_vd),
      .writes_vd_i (ds_writes_vd),
      .wide_d_i    (ds_wide_d),
      .wide_vs2_i  (ds_wide_vs2),
      .mask_d_i    (ds_mask_d),
      .single_d_i  (ds_single_d),
      .single_vs1_i(ds_single_vs1),
      .single_vs2_i(ds_single_vs2),
      .red_i       (ds_red),
      .slideup_i   (ds_slideup),
      .mem_i       (ds_mem),
      .mop_i       (ds_mop),
      .eew_i       (ds_eew),
      .vill_i      (vill_q),
      .sew_i       (cur_sew),
      .lmul_i      (cur_lmul),
      .vl_i        (vl_q),
      .vstart_i    (vstart_q),
      .illegal_o   (dec_illegal),
      .dst_regs_o  (dst_regs),
      .src_regs_o  (src_regs),
      .chk_o       (dec_chk),
      .clr_o       (dec_clr)
  );

  // ILLEGAL INSTRUCTIONS
  wire ds_alu = (ds_unit == UNIT_ALU0);
  wire ds_vector = !ds_pre_illegal && !ds_vset && !ds_csr;
  wire ds_illegal = ds_pre_illegal || (ds_vector && dec_illegal);

  // IN-FLIGHT TABLE
  wire [RGV_ROB_DEPTH-1:0] fly_valid;
  wire [RGV_UNIT_W-1:0] fly_unit[0:RGV_ROB_DEPTH-1];
  wire [RGV_ROB_DEPTH-1:0] war_hit;
  wire [NU-1:0] waw_unit_hit[0:RGV_ROB_DEPTH];

  assign waw_unit_hit[0] = {NU{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < RGV_ROB_DEPTH; slot = slot + 1) begin : g_fly
      localparam [RGV_ROB_W-1:0] SLOT_INDEX = slot;
      reg                   valid_q;
      reg  [RGV_UNIT_W-1:0] unit_q;
      reg  [  RGV_NREG-1:0] dst_q;
      reg  [  RGV_NREG-1:0] src_q;
      wire                  set = ds_issue && (rob_tail_i == SLOT_INDEX);
      wire [        NU-1:0] done_hit;
      wire                  waw_hit;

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
          dst_q   <= dst_regs;
          src_q   <= src_regs;
        end else if (done_hit != {NU{1'b0}}) begin
          valid_q <= 1'b0;
        end
      end

      // hazards against this entry
      assign fly_valid[slot] = valid_q;
      assign fly_unit[slot] = unit_q;
      assign war_hit[slot] = valid_q && ((src_q & dst_regs) != {RGV_NREG{1'b0}});
      assign waw_hit = valid_q && ((dst_q & dst_regs) != {RGV_NREG{1'b0}});
      assign waw_unit_hit[slot+1] = waw_unit_hit[slot] | (waw_hit ? unit_onehot(
          unit_q
      ) : {NU{1'b0}});
    end
  endgenerate

  wire          war = (war_hit != {RGV_ROB_DEPTH{1'b0}});
  wire [NU-1:0] waw_units = waw_unit_hit[RGV_ROB_DEPTH];

  // PRODUCERS OF THE SOURCES
  wire [NU-1:0] prod_hit                                 [0:RGV_NREG];

  assign prod_hit[0] = {NU{1'b0}};

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RGV_NREG; reg_index = reg_index + 1) begin : g_prod
      wire [RGV_ROB_W-1:0] writer = sb_tag_i[reg_index*RGV_ROB_W+:RGV_ROB_W];
      wire live = src_regs[reg_index] && sb_busy_i[reg_index] && fly_valid[writer];
      assign prod_hit[reg_index+1] = prod_hit[reg_index] | (live ? unit_onehot(
          fly_unit[writer]
      ) : {NU{1'b0}});
    end
  endgenerate

  // UNIT SELECTION
  // An ALU instruction follows an older in-flight writer of its destination to that
  // ALU, since write-backs stay in order only within one unit.
  wire [NU-1:0] unit_free = ~ex_busy_i;
  wire alu0_pick = waw_units[RGV_UNIT_ALU0] ? unit_free[RGV_UNIT_ALU0] :
                   (!waw_units[RGV_UNIT_ALU1] && unit_free[RGV_UNIT_ALU0]);
  wire alu1_pick = waw_units[RGV_UNIT_ALU1] ? unit_free[RGV_UNIT_ALU1] :
                   (!waw_units[RGV_UNIT_ALU0] && !unit_free[RGV_UNIT_ALU0] && unit_free[RGV_UNIT_ALU1]);
  wire [NU-1:0] alu_target = {{(NU - 2) {1'b0}}, alu1_pick, alu0_pick};
  wire [NU-1:0] alu_others = ~(unit_onehot(UNIT_ALU0) | unit_onehot(UNIT_ALU1));
  wire alu_waw_block = ((waw_units & alu_others) != {NU{1'b0}}) ||
                       (waw_units[RGV_UNIT_ALU0] && waw_units[RGV_UNIT_ALU1]);

  wire [NU-1:0] own_unit = unit_onehot(ds_unit);
  wire [NU-1:0] target = ds_alu ? alu_target : (own_unit & unit_free);
  wire waw_block = ds_alu ? alu_waw_block : ((waw_units & ~own_unit) != {NU{1'b0}});
  wire unit_go = !war && !waw_block && (target != {NU{1'b0}});

  // DISPATCH DECISION
  // Each CSR access that touches vstart or the fixed-point state waits for an empty
  // ROB, so it sees every older saturation and no older instruction sees its write.
  // While an internal error waits for an instruction to trap at, the next one is
  // allocated into the empty ROB without a unit and changes no state, and the
  // commit unit turns it into the trap.
  wire ds_err = cmt_err_i;
  wire ds_base = ds_valid && !stop_q && !rob_full_i && !flush_i && !cmt_restore_i &&
                 (!ds_err || rob_empty_i);
  wire csr_go = !ds_csr_sync || rob_empty_i;
  wire kind_go = (ds_illegal || ds_err) ? 1'b1 : ds_vset ? 1'b1 : ds_csr ? csr_go : unit_go;
  wire ds_go = ds_base && kind_go;
  wire ds_run = ds_go && !ds_err;
  assign ds_issue = ds_run && !ds_illegal && ds_vector;
  wire [NU-1:0] ds_target = ds_issue ? target : {NU{1'b0}};
  assign target_index = target[RGV_UNIT_ALU1] ? UNIT_ALU1 : ds_unit;

  assign ds_fire = ds_go;

  // VSET
  wire new_vill = ds_rs2[31];
  wire [7:0] new_vtype = ds_rs2[7:0];
  wire [3:0] new_ratio = 4'd6 + {2'd0, new_vtype[1:0]} - {1'b0, new_vtype[5:3]};
  wire [3:0] cur_ratio = 4'd6 + {2'd0, cur_lmul} - {2'd0, cur_sew};
  wire [RGV_VL_W-1:0] new_vlmax = (10'd64 << new_vtype[1:0]) >> new_vtype[4:3];

  // keeping vl needs an unchanged VLMAX; a vill vtype has none
  wire vset_vill = new_vill || (ds_vset_keep && (vill_q || (new_ratio != cur_ratio)));
  wire [RGV_VL_W-1:0] vset_vl = vset_vill ? {RGV_VL_W{1'b0}} :
                                ds_vset_keep ? vl_q :
                                ds_vset_max ? new_vlmax : ds_scalar[RGV_VL_W-1:0];

  // CSR ACCESS
  wire [11:0] csr_num = ds_insn[31:20];
  wire [1:0] csr_func = ds_insn[13:12];
  reg [RGV_XLEN-1:0] csr_old;

  always @(*) begin
    case (csr_num)
      RGV_CSR_VSTART: csr_old = {{(RGV_XLEN - RGV_VSTART_W) {1'b0}}, vstart_q};
      RGV_CSR_VXSAT: csr_old = {{(RGV_XLEN - 1) {1'b0}}, vxsat_q};
      RGV_CSR_VXRM: csr_old = {{(RGV_XLEN - 2) {1'b0}}, vxrm_q};
      RGV_CSR_VCSR: csr_old = {{(RGV_XLEN - 3) {1'b0}}, vxrm_q, vxsat_q};
      RGV_CSR_VL: csr_old = {{(RGV_XLEN - RGV_VL_W) {1'b0}}, vl_q};
      RGV_CSR_VTYPE: csr_old = {vill_q, 23'd0, vtype_q};
      RGV_CSR_VLENB: csr_old = VLENB;
      default: csr_old = {RGV_XLEN{1'b0}};
    endcase
  end

  wire [RGV_VSTART_W-1:0] csr_src = ds_scalar[RGV_VSTART_W-1:0];
  wire [RGV_VSTART_W-1:0] csr_cur = csr_old[RGV_VSTART_W-1:0];
  wire [RGV_VSTART_W-1:0] csr_new = (csr_func == 2'b01) ? csr_src :
                                    (csr_func == 2'b10) ? (csr_cur | csr_src) : (csr_cur & ~csr_src);
  wire csr_we = ds_run && !ds_illegal && ds_csr && ds_csr_write;
  wire csr_we_vstart = csr_we && (csr_num == RGV_CSR_VSTART);
  wire csr_we_vxsat = csr_we && ((csr_num == RGV_CSR_VXSAT) || (csr_num == RGV_CSR_VCSR));
  wire csr_we_vxrm = csr_we && ((csr_num == RGV_CSR_VXRM) || (csr_num == RGV_CSR_VCSR));
  wire [1:0] csr_vxrm = (csr_num == RGV_CSR_VCSR) ? csr_new[2:1] : csr_new[1:0];

  // STATE UPDATE
  wire vset_we = ds_run && !ds_illegal && ds_vset;
  wire vector_done = ds_run && !ds_illegal && !ds_csr;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vill_q  <= 1'b1;
      vtype_q <= 8'd0;
      vl_q    <= {RGV_VL_W{1'b0}};
    end else if (cmt_trap_i) begin
      vill_q  <= cmt_trap_vtype_i[8];
      vtype_q <= cmt_trap_vtype_i[7:0];
      vl_q    <= cmt_trap_vl_i;
    end else if (vset_we) begin
      vill_q  <= vset_vill;
      vtype_q <= vset_vill ? 8'd0 : new_vtype;
      vl_q    <= vset_vl;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vstart_q <= {RGV_VSTART_W{1'b0}};
    end else if (cmt_trap_i) begin
      vstart_q <= cmt_trap_vstart_i;
    end else if (csr_we_vstart) begin
      vstart_q <= csr_new;
    end else if (vector_done) begin
      vstart_q <= {RGV_VSTART_W{1'b0}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vxrm_q  <= RGV_VXRM_RNU;
      vxsat_q <= 1'b0;
    end else begin
      if (csr_we_vxrm) begin
        vxrm_q <= csr_vxrm;
      end
      if (csr_we_vxsat) begin
        vxsat_q <= csr_new[0];
      end else if (cmt_valid_i && cmt_vxsat_i) begin
        vxsat_q <= 1'b1;
      end
    end
  end

  // STOP BEHIND A TRAP
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (flush_i) begin
      stop_q <= 1'b0;
    end else if (ds_go && (ds_illegal || ds_err)) begin
      stop_q <= 1'b1;
    end
  end

  // DISPATCH BUS
  assign ds_valid_o = ds_target;
  assign ds_op_o = ds_op;
  assign ds_masked_o = !ds_insn[25];
  assign ds_opnd_o = ds_opnd;
  assign ds_wide_vs2_o = ds_wide_vs2;
  assign ds_vd_o = ds_insn[11:7];
  assign ds_vs1_o = ds_insn[19:15];
  assign ds_vs2_o = ds_insn[24:20];
  assign ds_scalar_o = ds_scalar;
  assign ds_rs2_o = ds_rs2;
  assign ds_sew_o = cur_sew;
  assign ds_lmul_o = cur_lmul;
  assign ds_vl_o = vl_q;
  assign ds_vstart_o = vstart_q;
  assign ds_vxrm_o = vxrm_q;
  assign ds_rob_o = rob_tail_i;
  assign ds_chk_o = dec_chk;
  assign ds_prod_o = prod_hit[RGV_NREG];
  assign ds_mop_o = ds_mop;
  assign ds_eew_o = ds_eew;

  // ROB ALLOCATION
  assign alloc_valid_o = ds_go;
  assign alloc_tag_o = ds_tag;
  assign alloc_unit_o = ds_issue ? target_index : UNIT_NONE;
  assign alloc_done_o = !ds_issue;
  assign alloc_trap_o = ds_illegal && !ds_err;
  assign alloc_cause_o = alloc_trap_o ? RGV_CAUSE_ILLEGAL : {RGV_CAUSE_W{1'b0}};
  assign alloc_data_o   = ds_err ? {RGV_XLEN{1'b0}} :
                          ds_illegal ? ds_insn :
                          ds_vset ? {{(RGV_XLEN - RGV_VL_W) {1'b0}}, vset_vl} :
                          ds_csr ? csr_old : {RGV_XLEN{1'b0}};
  assign alloc_vstart_o = vstart_q;
  assign alloc_vtype_o = {vill_q, vtype_q};
  assign alloc_vl_o = vl_q;

  // SCOREBOARD DISPATCH
  // Only registers that hold an EG the instruction writes take its tag. A register
  // it leaves alone keeps its older writer, which a same-unit successor may share.
  wire [RGV_NREG-1:0] sb_regs;

  genvar sb_reg;
  generate
    for (sb_reg = 0; sb_reg < RGV_NREG; sb_reg = sb_reg + 1) begin : g_sb_reg
      assign sb_regs[sb_reg] = (dec_clr[sb_reg*RGV_EGS+:RGV_EGS] != {RGV_EGS{1'b0}});
    end
  endgenerate

  assign sb_ds_valid_o = ds_issue && ds_writes_vd;
  assign sb_ds_regs_o  = sb_regs;
  assign sb_ds_clr_o   = dec_clr;

endmodule
