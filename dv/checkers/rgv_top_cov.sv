// Cover points of the verification plan, sampled at the units' interfaces.
module rgv_top_cov #(
    parameter int NU = 5,
    parameter int NRD = 3,
    parameter int NWR = 2,
    parameter int EGA_W = 7,
    parameter int ROB_W = 3,
    parameter int VL_W = 10,
    parameter int VSTART_W = 9,
    parameter int UL_W = 6,
    parameter int UL_DEPTH = 32,
    parameter int NLAT = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // dispatch bus
    input logic [      NU-1:0] ds_valid,
    input logic [         1:0] ds_sew,
    input logic [         1:0] ds_lmul,
    input logic [    VL_W-1:0] ds_vl,
    input logic [VSTART_W-1:0] ds_vstart,
    input logic [         1:0] ds_vxrm,
    input logic [   ROB_W-1:0] ds_rob,
    input logic [         1:0] ds_mop,

    // micro-op requests and grants
    input logic [            NU-1:0] gr_req,
    input logic [        NU*NRD-1:0] gr_rd_en,
    input logic [  NU*NRD*EGA_W-1:0] gr_rd_addr,
    input logic [            NU-1:0] gr_wr_en,
    input logic [      NU*ROB_W-1:0] gr_rob,
    input logic [         NU*NU-1:0] gr_prod,
    input logic [            NU-1:0] gr_gnt,
    input logic [         ROB_W-1:0] rob_head,
    input logic [           NWR-1:0] wp_valid,
    input logic [     NWR*EGA_W-1:0] wp_addr,

    // replay and traps
    input logic [NU-1:0] rp_kill,
    input logic          rp_squash,
    input logic          err_valid,
    input logic          sb_fault,

    // completion
    input logic [      NU-1:0] sat_valid,
    input logic [NU*ROB_W-1:0] sat_rob,
    input logic [      NU-1:0] cpl_valid,
    input logic                cpl_trap,
    input logic [         4:0] cpl_cause,
    input logic [VSTART_W-1:0] cpl_vstart,

    // response port
    input logic       resp_valid_o,
    input logic       resp_ready_i,
    input logic       resp_trap_o,
    input logic [4:0] resp_cause_o,

    // occupancy
    input logic            rob_full,
    input logic [UL_W-1:0] ul_used,
    input logic            iq_full,
    input logic            st_store,
    input logic            st_fetching,
    input logic [     5:0] st_issue,
    input logic [     5:0] st_floor,
    input logic [     5:0] st_end,

    // arbiter state
    input logic [      NU-1:0] arb_unit_ok,
    input logic [NLAT*NWR-1:0] arb_port_free,
    input logic                arb_credit     // at least one undo-log credit this cycle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rgv_defines.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int STORE_BUFFER_EGS = 8;

  typedef enum logic [1:0] {
    FULL_IQ,
    FULL_ROB,
    FULL_STORE_BUFFER,
    FULL_UNDO_LOG
  } full_e;

  typedef enum logic [1:0] {
    ARB_CHAIN_OVER_OLDEST,
    ARB_CONSUMER_OVER_PRODUCER,
    ARB_WRITE_PORT,
    ARB_LOG_CREDIT
  } contention_e;

  typedef enum logic [1:0] {
    POS_FIRST,
    POS_MIDDLE,
    POS_LAST
  } position_e;

  // COVER GROUPS
  covergroup cg_chain with function sample (logic [4:0] position);
    cp_position: coverpoint position {bins eg[] = {[0 : 31]};}
  endgroup

  covergroup cg_replay with function sample (int unit, bit in_ex);
    cp_unit: coverpoint unit {
      bins alu0 = {RGV_UNIT_ALU0};
      bins alu1 = {RGV_UNIT_ALU1};
      bins mul = {RGV_UNIT_MUL};
      bins rdp = {RGV_UNIT_RDP};
      bins lsu = {RGV_UNIT_LSU};
    }
    cp_stage: coverpoint in_ex {bins rd = {0}; bins ex = {1};}
    x_unit_stage: cross cp_unit, cp_stage;
  endgroup

  covergroup cg_trap with function sample (logic [4:0] cause);
    cp_cause: coverpoint cause {
      bins illegal = {RGV_CAUSE_ILLEGAL};
      bins load_misaligned = {RGV_CAUSE_LOAD_MISALIGNED};
      bins load_access = {RGV_CAUSE_LOAD_ACCESS};
      bins store_misaligned = {RGV_CAUSE_STORE_MISALIGNED};
      bins store_access = {RGV_CAUSE_STORE_ACCESS};
      bins vrf_uncorrectable = {RGV_CAUSE_VRF_UNCORRECTABLE};
      bins ctrl_uncorrectable = {RGV_CAUSE_CTRL_UNCORRECTABLE};
    }
  endgroup

  covergroup cg_access_fault with function sample (logic [1:0] mode, bit store, position_e position);
    cp_mode: coverpoint mode {
      bins unit_stride = {RGV_MOP_UNIT};
      bins strided = {RGV_MOP_STRIDED};
      bins indexed = {RGV_MOP_INDEXED};
    }
    cp_dir: coverpoint store {bins load = {0}; bins store = {1};}
    cp_position: coverpoint position {
      bins first = {POS_FIRST};
      bins middle = {POS_MIDDLE};
      bins last = {POS_LAST};
    }
    x_mode_dir_position: cross cp_mode, cp_dir, cp_position;
  endgroup

  covergroup cg_full with function sample (full_e which);
    cp_full: coverpoint which {
      bins issue_queue = {FULL_IQ};
      bins rob = {FULL_ROB};
      bins store_buffer = {FULL_STORE_BUFFER};
      bins undo_log = {FULL_UNDO_LOG};
    }
  endgroup

  covergroup cg_contention with function sample (contention_e kind);
    cp_kind: coverpoint kind {
      bins chain_over_oldest = {ARB_CHAIN_OVER_OLDEST};
      bins consumer_over_producer = {ARB_CONSUMER_OVER_PRODUCER};
      bins write_port = {ARB_WRITE_PORT};
      bins log_credit = {ARB_LOG_CREDIT};
    }
  endgroup

  covergroup cg_saturation with function sample (logic [1:0] vxrm);
    cp_vxrm: coverpoint vxrm {
      bins rnu = {2'd0};
      bins rne = {2'd1};
      bins rdn = {2'd2};
      bins rod = {2'd3};
    }
  endgroup

  covergroup cg_vtype with function sample (logic [1:0] sew, logic [1:0] lmul);
    cp_sew: coverpoint sew {
      bins e8 = {RGV_SEW_8};
      bins e16 = {RGV_SEW_16};
      bins e32 = {RGV_SEW_32};
    }
    cp_lmul: coverpoint lmul {
      bins m1 = {RGV_LMUL_1};
      bins m2 = {RGV_LMUL_2};
      bins m4 = {RGV_LMUL_4};
      bins m8 = {RGV_LMUL_8};
    }
    x_sew_lmul: cross cp_sew, cp_lmul;
  endgroup

  cg_chain        chain_cov = new;
  cg_replay       replay_cov = new;
  cg_trap         trap_cov = new;
  cg_access_fault fault_cov = new;
  cg_full         full_cov = new;
  cg_contention   contention_cov = new;
  cg_saturation   saturation_cov = new;
  cg_vtype        vtype_cov = new;

  // STATE CAPTURED AT DISPATCH
  logic [1:0] unit_lmul_q[NU];
  logic [1:0] vxrm_by_rob_q[1 << ROB_W];
  logic [1:0] lsu_mop_q;
  logic [VSTART_W-1:0] lsu_vstart_q;
  logic [VL_W-1:0] lsu_vl_q;
  logic [NU-1:0] gnt_q;  // micro-ops now in RD
  logic sb_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unit = 0; unit < NU; unit++) unit_lmul_q[unit] <= '0;
      for (int entry = 0; entry < (1 << ROB_W); entry++) vxrm_by_rob_q[entry] <= '0;
      lsu_mop_q <= '0;
      lsu_vstart_q <= '0;
      lsu_vl_q <= '0;
      gnt_q <= '0;
      sb_fault_q <= 1'b0;
    end else begin
      for (int unit = 0; unit < NU; unit++) begin
        if (ds_valid[unit]) unit_lmul_q[unit] <= ds_lmul;
      end
      if (|ds_valid) vxrm_by_rob_q[ds_rob] <= ds_vxrm;
      if (ds_valid[RGV_UNIT_LSU]) begin
        lsu_mop_q <= ds_mop;
        lsu_vstart_q <= ds_vstart;
        lsu_vl_q <= ds_vl;
      end
      gnt_q <= gr_gnt;
      sb_fault_q <= sb_fault;
    end
  end

  // CHAIN READS
  // A slot reads a chain register when a write port writes its EG in the
  // cycle of the request.
  logic [NU-1:0] chain_req;
  logic [4:0] chain_position[NU];
  logic [EGA_W-1:0] slot_addr;
  logic [4:0] group_mask;

  always_comb begin
    for (int unit = 0; unit < NU; unit++) begin
      chain_req[unit] = 1'b0;
      chain_position[unit] = '0;
      group_mask = 5'((4 << unit_lmul_q[unit]) - 1);
      for (int slot = NRD - 1; slot >= 0; slot--) begin
        slot_addr = gr_rd_addr[(unit*NRD+slot)*EGA_W+:EGA_W];
        for (int port = 0; port < NWR; port++) begin
          if (gr_req[unit] && gr_rd_en[unit*NRD+slot] && wp_valid[port]
              && wp_addr[port*EGA_W+:EGA_W] == slot_addr) begin
            chain_req[unit] = 1'b1;
            chain_position[unit] = slot_addr[4:0] & group_mask;
          end
        end
      end
    end
  end

  // ARBITER CONTENTION
  // A write is refused for want of a port when the writes already granted at
  // its latency use up the ports that no reservation holds.
  logic [NU-1:0] oldest_req;
  logic [NU-1:0] write_refused;
  logic [NU-1:0] credit_refused;
  logic chain_over_oldest;
  logic consumer_over_producer;
  int latency[NU];
  int free_ports;
  int granted_writes;

  always_comb begin
    for (int unit = 0; unit < NU; unit++) begin
      if (unit == RGV_UNIT_MUL) latency[unit] = RGV_LAT_MUL;
      else if (unit == RGV_UNIT_RDP) latency[unit] = RGV_LAT_RDP;
      else if (unit == RGV_UNIT_LSU) latency[unit] = RGV_LAT_LSU;
      else latency[unit] = RGV_LAT_ALU;
    end

    for (int unit = 0; unit < NU; unit++) begin
      oldest_req[unit] = gr_req[unit] && gr_rob[unit*ROB_W+:ROB_W] == rob_head;
      free_ports = $countones(arb_port_free[latency[unit]*NWR+:NWR]);
      granted_writes = 0;
      for (int other = 0; other < NU; other++) begin
        if (gr_gnt[other] && gr_wr_en[other] && latency[other] == latency[unit]) granted_writes++;
      end
      write_refused[unit] = arb_unit_ok[unit] && gr_wr_en[unit] && !gr_gnt[unit]
          && granted_writes >= free_ports;
      credit_refused[unit] = arb_unit_ok[unit] && gr_wr_en[unit] && !oldest_req[unit]
          && !gr_gnt[unit] && !arb_credit;
    end

    chain_over_oldest = 1'b0;
    consumer_over_producer = 1'b0;
    for (int winner = 0; winner < NU; winner++) begin
      for (int loser = 0; loser < NU; loser++) begin
        if (winner != loser && gr_gnt[winner] && gr_req[loser] && !gr_gnt[loser]) begin
          if (chain_req[winner] && !oldest_req[winner] && oldest_req[loser] && !chain_req[loser])
            chain_over_oldest = 1'b1;
          if (gr_prod[winner*NU+loser] && !chain_req[winner] && !chain_req[loser])
            consumer_over_producer = 1'b1;
        end
      end
    end
  end

  // REPLAY
  // Kills after an uncorrectable word or a scoreboard fault belong to a trap.
  wire replay = rp_squash && !err_valid && !sb_fault_q;

  // ACCESS FAULTS
  wire lsu_fault = cpl_valid[RGV_UNIT_LSU] && cpl_trap
      && (cpl_cause == RGV_CAUSE_LOAD_ACCESS || cpl_cause == RGV_CAUSE_STORE_ACCESS);
  position_e fault_position;

  always_comb begin
    if (cpl_vstart == lsu_vstart_q) fault_position = POS_FIRST;
    else if (VL_W'(cpl_vstart) == lsu_vl_q - 1'b1) fault_position = POS_LAST;
    else fault_position = POS_MIDDLE;
  end

  // STORE BUFFER
  // Data still wanted, but eight EGs above the lowest one still needed are held.
  wire store_buffer_full = st_store && st_fetching && st_issue < st_end
      && st_issue >= st_floor + 6'(STORE_BUFFER_EGS);

  // SAMPLING
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unit = 0; unit < NU; unit++) begin
        if (gr_gnt[unit] && chain_req[unit]) chain_cov.sample(chain_position[unit]);
        if (replay && gnt_q[unit]) replay_cov.sample(unit, 1'b0);
        if (replay && rp_kill[unit]) replay_cov.sample(unit, 1'b1);
        if (sat_valid[unit]) saturation_cov.sample(vxrm_by_rob_q[sat_rob[unit*ROB_W+:ROB_W]]);
      end

      if (resp_valid_o && resp_ready_i && resp_trap_o) trap_cov.sample(resp_cause_o);
      if (lsu_fault) fault_cov.sample(lsu_mop_q, cpl_cause == RGV_CAUSE_STORE_ACCESS, fault_position);

      if (iq_full) full_cov.sample(FULL_IQ);
      if (rob_full) full_cov.sample(FULL_ROB);
      if (store_buffer_full) full_cov.sample(FULL_STORE_BUFFER);
      if (ul_used == UL_W'(UL_DEPTH)) full_cov.sample(FULL_UNDO_LOG);

      if (chain_over_oldest) contention_cov.sample(ARB_CHAIN_OVER_OLDEST);
      if (consumer_over_producer) contention_cov.sample(ARB_CONSUMER_OVER_PRODUCER);
      if (|write_refused) contention_cov.sample(ARB_WRITE_PORT);
      if (|credit_refused) contention_cov.sample(ARB_LOG_CREDIT);

      if (|ds_valid) vtype_cov.sample(ds_sew, ds_lmul);
    end
  end

endmodule

bind rgv_top rgv_top_cov u_top_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ds_valid       (ds_valid),
    .ds_sew         (ds_sew),
    .ds_lmul        (ds_lmul),
    .ds_vl          (ds_vl),
    .ds_vstart      (ds_vstart),
    .ds_vxrm        (ds_vxrm),
    .ds_rob         (ds_rob),
    .ds_mop         (ds_mop),
    .gr_req         (gr_req),
    .gr_rd_en       (gr_rd_en),
    .gr_rd_addr     (gr_rd_addr),
    .gr_wr_en       (gr_wr_en),
    .gr_rob         (gr_rob),
    .gr_prod        (gr_prod),
    .gr_gnt         (gr_gnt),
    .rob_head       (rob_head),
    .wp_valid       (wp_valid),
    .wp_addr        (wp_addr),
    .rp_kill        (rp_kill),
    .rp_squash      (rp_squash),
    .err_valid      (err_valid),
    .sb_fault       (sb_fault),
    .sat_valid      (sat_valid),
    .sat_rob        (sat_rob),
    .cpl_valid      (cpl_valid),
    .cpl_trap       (cpl_trap),
    .cpl_cause      (cpl_cause),
    .cpl_vstart     (cpl_vstart),
    .resp_valid_o   (resp_valid_o),
    .resp_ready_i   (resp_ready_i),
    .resp_trap_o    (resp_trap_o),
    .resp_cause_o   (resp_cause_o),
    .rob_full       (rob_full),
    .ul_used        (ul_used),
    .iq_full        (u_issue.u_iq.queue_full),
    .st_store       (u_lsu.u_seq.store_i),
    .st_fetching    (u_lsu.u_seq.fetching_i),
    .st_issue       (u_lsu.u_seq.st_issue_q),
    .st_floor       (u_lsu.u_seq.data_floor_i),
    .st_end         (u_lsu.u_seq.dend_i),
    .arb_unit_ok    (u_vrf.u_arb.unit_ok),
    .arb_port_free  (u_vrf.u_arb.port_free),
    .arb_credit     (u_vrf.u_arb.log_credits[1])
);
