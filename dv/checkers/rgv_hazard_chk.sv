// The assertions sample the reset that the design uses asynchronously.
/* verilator lint_off SYNCASYNCNET */
module rgv_hazard_chk #(
    parameter int DEPTH = 8,
    parameter int NU    = 5,
    parameter int NREG  = 32
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input logic [       DEPTH-1:0] fly_valid_i,
    input logic [       DEPTH-1:0] fly_valid_chk_i,
    input logic [     DEPTH*3-1:0] fly_unit_i,
    input logic [       DEPTH-1:0] fly_unit_par_i,
    input logic [       DEPTH-1:0] fly_par_i,
    input logic [    DEPTH*32-1:0] fly_dst_i,
    input logic [    DEPTH*32-1:0] fly_src_i,
    input logic [       DEPTH-1:0] fly_aligned_i,
    input logic [     DEPTH*2-1:0] fly_emul_i,
    input logic [       DEPTH-1:0] fly_mask_i,
    input logic [       DEPTH-1:0] fly_body_i,
    input logic [     DEPTH*5-1:0] fly_first_i,
    input logic [     DEPTH*5-1:0] fly_last_i,
    input logic [        NU*3-1:0] last_rob_i,
    input logic [          NU-1:0] last_par_i,
    input logic [DEPTH*NREG*2-1:0] own_i,
    input logic [  DEPTH*NREG-1:0] own_par_i,
    input logic                    fault_o
);

  // The testbench sets table_upset in the cycle it deposits into a table. The
  // upset value stays until a flush clears the tables, so the flush clears
  // the flag too.
  bit table_upset;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) table_upset <= 1'b0;
    else if (flush_i) table_upset <= 1'b0;
  end

  // STORED CHECKS
  // An in-flight entry's fields count only while it is valid, and its valid bit is
  // held against its copy.
  logic [DEPTH-1:0] fly_fail;
  logic [NU-1:0] last_fail;
  logic [DEPTH*NREG-1:0] own_fail;
  logic any_fail;
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      fly_fail[e] = (fly_valid_i[e] != fly_valid_chk_i[e]) ||
          (fly_valid_i[e] && ((^{fly_unit_par_i[e], fly_unit_i[3*e+:3]}) ||
           (^{fly_par_i[e], fly_dst_i[NREG*e+:NREG], fly_src_i[NREG*e+:NREG], fly_aligned_i[e],
              fly_emul_i[2*e+:2], fly_mask_i[e], fly_body_i[e], fly_first_i[5*e+:5], fly_last_i[5*e+:5]})));
    end
    for (int u = 0; u < NU; u++) last_fail[u] = ^{last_par_i[u], last_rob_i[3*u+:3]};
    for (int f = 0; f < DEPTH * NREG; f++) own_fail[f] = ^{own_par_i[f], own_i[2*f+:2]};
    any_fail = (fly_fail != '0) || (last_fail != '0) || (own_fail != '0);
  end

  a_tables_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !table_upset |-> !any_fail)
  else $error("in-flight table, last-instruction register or generation table fails its check");

  // FAULT REPORT
  // A failing check is reported in the next cycle, once between flushes.
  logic reported_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reported_q <= 1'b0;
    else if (flush_i) reported_q <= 1'b0;
    else if (fault_o) reported_q <= 1'b1;
  end

  a_fault_raised :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_fail && !flush_i && !fault_o && !reported_q |=> fault_o)
  else $error("a failing table check was not reported as a fault in the next cycle");

  a_fault_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !any_fail |=> !fault_o)
  else $error("fault reported without a failing table check");

  a_fault_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_o |=> !fault_o)
  else $error("fault reported in two cycles in a row");

endmodule

bind rgv_issue_hazard rgv_hazard_chk #(
    .DEPTH(DEPTH),
    .NU   (NU),
    .NREG (NREG)
) u_hazard_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(flush_i),
    .fly_valid_i({
      g_fly[7].valid_q,
      g_fly[6].valid_q,
      g_fly[5].valid_q,
      g_fly[4].valid_q,
      g_fly[3].valid_q,
      g_fly[2].valid_q,
      g_fly[1].valid_q,
      g_fly[0].valid_q
    }),
    .fly_valid_chk_i({
      g_fly[7].valid_chk_q,
      g_fly[6].valid_chk_q,
      g_fly[5].valid_chk_q,
      g_fly[4].valid_chk_q,
      g_fly[3].valid_chk_q,
      g_fly[2].valid_chk_q,
      g_fly[1].valid_chk_q,
      g_fly[0].valid_chk_q
    }),
    .fly_unit_i({
      g_fly[7].unit_q,
      g_fly[6].unit_q,
      g_fly[5].unit_q,
      g_fly[4].unit_q,
      g_fly[3].unit_q,
      g_fly[2].unit_q,
      g_fly[1].unit_q,
      g_fly[0].unit_q
    }),
    .fly_unit_par_i({
      g_fly[7].unit_par_q,
      g_fly[6].unit_par_q,
      g_fly[5].unit_par_q,
      g_fly[4].unit_par_q,
      g_fly[3].unit_par_q,
      g_fly[2].unit_par_q,
      g_fly[1].unit_par_q,
      g_fly[0].unit_par_q
    }),
    .fly_par_i({
      g_fly[7].par_q,
      g_fly[6].par_q,
      g_fly[5].par_q,
      g_fly[4].par_q,
      g_fly[3].par_q,
      g_fly[2].par_q,
      g_fly[1].par_q,
      g_fly[0].par_q
    }),
    .fly_dst_i({
      g_fly[7].dst_q,
      g_fly[6].dst_q,
      g_fly[5].dst_q,
      g_fly[4].dst_q,
      g_fly[3].dst_q,
      g_fly[2].dst_q,
      g_fly[1].dst_q,
      g_fly[0].dst_q
    }),
    .fly_src_i({
      g_fly[7].src_q,
      g_fly[6].src_q,
      g_fly[5].src_q,
      g_fly[4].src_q,
      g_fly[3].src_q,
      g_fly[2].src_q,
      g_fly[1].src_q,
      g_fly[0].src_q
    }),
    .fly_aligned_i({
      g_fly[7].aligned_q,
      g_fly[6].aligned_q,
      g_fly[5].aligned_q,
      g_fly[4].aligned_q,
      g_fly[3].aligned_q,
      g_fly[2].aligned_q,
      g_fly[1].aligned_q,
      g_fly[0].aligned_q
    }),
    .fly_emul_i({
      g_fly[7].emul_q,
      g_fly[6].emul_q,
      g_fly[5].emul_q,
      g_fly[4].emul_q,
      g_fly[3].emul_q,
      g_fly[2].emul_q,
      g_fly[1].emul_q,
      g_fly[0].emul_q
    }),
    .fly_mask_i({
      g_fly[7].mask_q,
      g_fly[6].mask_q,
      g_fly[5].mask_q,
      g_fly[4].mask_q,
      g_fly[3].mask_q,
      g_fly[2].mask_q,
      g_fly[1].mask_q,
      g_fly[0].mask_q
    }),
    .fly_body_i({
      g_fly[7].body_q,
      g_fly[6].body_q,
      g_fly[5].body_q,
      g_fly[4].body_q,
      g_fly[3].body_q,
      g_fly[2].body_q,
      g_fly[1].body_q,
      g_fly[0].body_q
    }),
    .fly_first_i({
      g_fly[7].first_q,
      g_fly[6].first_q,
      g_fly[5].first_q,
      g_fly[4].first_q,
      g_fly[3].first_q,
      g_fly[2].first_q,
      g_fly[1].first_q,
      g_fly[0].first_q
    }),
    .fly_last_i({
      g_fly[7].last_q,
      g_fly[6].last_q,
      g_fly[5].last_q,
      g_fly[4].last_q,
      g_fly[3].last_q,
      g_fly[2].last_q,
      g_fly[1].last_q,
      g_fly[0].last_q
    }),
    .last_rob_i(last_rob_q),
    .last_par_i(last_par_q),
    .own_i(own_q),
    .own_par_i(own_par_q),
    .fault_o(fault_o)
);
