// Formal harness: a ready ranked micro-op is refused in at most GRANT_WAIT_LIMIT cycles before its grant.
module rgv_grant_bound_fv #(
    parameter int NREG  = 8,
    parameter int EGS   = 2,
    parameter int NUNIT = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // requests
    input logic [        NUNIT-1:0] req_valid_i,
    input logic [        NUNIT-1:0] req_first_i,
    input logic [      NUNIT*3-1:0] req_rd_en_i,
    input logic [    NUNIT*3*4-1:0] req_rd_addr_i,
    input logic [      NUNIT*3-1:0] req_rd_chk_i,
    input logic [        NUNIT-1:0] req_wr_en_i,
    input logic [      NUNIT*4-1:0] req_wr_addr_i,
    input logic [      NUNIT*3-1:0] req_rob_i,
    input logic [  NUNIT*NUNIT-1:0] req_prod_i,
    input logic [        NUNIT-1:0] ds_valid_i,
    input logic [        NUNIT-1:0] ds_prod_i,

    // scoreboard, commit and register file
    input logic                 gnt_hold_i,
    input logic                 clear_busy_i,
    input logic [          2:0] rob_head_i,
    input logic [NREG*EGS*2-1:0] sb_pend_i,
    input logic [ 8*NREG*2-1:0] iss_own_i,
    input logic [    NUNIT-1:0] req_wr_ok_i,
    input logic [          5:0] ul_used_i,
    input logic [    NUNIT-1:0] kill_i,
    input logic [    NUNIT-1:0] drain_i,
    input logic                 squash_i,
    input logic                 flush_i,
    input logic [          1:0] due_bad_i
);

  localparam int NEG = NREG * EGS;
  localparam int EGA_W = 4;
  localparam int NRD = 3;
  localparam int NWR = 2;
  localparam int DEPTH = 5;
  localparam int GRANT_WAIT_LIMIT = 12;
  localparam int WAIT_W = 4;

  logic [NUNIT-1:0] gnt;

  /* verilator lint_off PINCONNECTEMPTY */
  rgv_vrf_arb #(
      .NUNIT (NUNIT),
      .NRD   (NRD),
      .NWR   (NWR),
      .NEG   (NEG),
      .EGA_W (EGA_W),
      .EGS   (EGS),
      .ROB_W (3),
      .UNIT_W(3),
      .DEPTH (DEPTH)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_rd_en_i  (req_rd_en_i),
      .req_rd_addr_i(req_rd_addr_i),
      .req_rd_chk_i (req_rd_chk_i),
      .req_wr_en_i  (req_wr_en_i),
      .req_wr_addr_i(req_wr_addr_i),
      .req_rob_i    (req_rob_i),
      .req_first_i  (req_first_i),
      .req_wr_ok_i  (req_wr_ok_i),
      .req_prod_i   (req_prod_i),
      .ds_valid_i   (ds_valid_i),
      .ds_prod_i    (ds_prod_i),
      .gnt_o        (gnt),
      .gnt_hold_i   (gnt_hold_i),
      .clear_busy_i (clear_busy_i),
      .rob_head_i   (rob_head_i),
      .sb_pend_i    (sb_pend_i),
      .iss_own_i    (iss_own_i),
      .ul_used_i    (ul_used_i),
      .kill_i       (kill_i),
      .drain_i      (drain_i),
      .squash_i     (squash_i),
      .flush_i      (flush_i),
      .busy_o       (),
      .rd_valid_o   (),
      .rd_sel_o     (),
      .rd_addr_o    (),
      .rd_chk_o     (),
      .rd_own_o     (),
      .rd_early_o   (),
      .opd_src_o    (),
      .due_valid_o  (),
      .due_unit_o   (),
      .due_addr_o   (),
      .due_rob_o    (),
      .due_bad_i    (due_bad_i),
      .next_valid_o (),
      .next_addr_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  // Every input is free but dispatch, which sends to one unit at most.
  logic started_q;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    assume (started_q || !rst_ni);
    assume ((ds_valid_i & (ds_valid_i - 1'b1)) == '0);
  end

  // READY AND REFUSED
  // Ready: a ranked request whose reads are all ready while grants are
  // allowed, and whose write, when it needs an undo-log credit, finds one
  // left at the start of the cycle. The read and credit lookups are the
  // arbiter's own.
  logic [NUNIT-1:0] ready;
  logic [NUNIT-1:0] refused;
  logic [NUNIT*WAIT_W-1:0] wait_q;

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      ready[u] = u_arb.unit_ok[u] && (!u_arb.log_write[u] || u_arb.log_credits[1]);
      refused[u] = ready[u] && !gnt[u];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int u = 0; u < NUNIT; u++) begin
        if (gnt[u] || !req_valid_i[u] || req_first_i[u]) wait_q[u*WAIT_W+:WAIT_W] <= '0;
        else if (refused[u] && wait_q[u*WAIT_W+:WAIT_W] <= WAIT_W'(GRANT_WAIT_LIMIT))
          wait_q[u*WAIT_W+:WAIT_W] <= wait_q[u*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  // PROPERTY
  always_comb begin
    if (rst_ni && started_q) begin
      for (int u = 0; u < NUNIT; u++) begin
        if (refused[u]) assert (wait_q[u*WAIT_W+:WAIT_W] < WAIT_W'(GRANT_WAIT_LIMIT));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && started_q) begin
      cover (refused[3] && wait_q[3*WAIT_W+:WAIT_W] == 4'd4);
      // granted while urgent, after refusals as the order's last unit
      cover (gnt[3] && u_arb.urgent_q[3] && u_arb.order_q[2*NUNIT+3]);
    end
  end

endmodule
