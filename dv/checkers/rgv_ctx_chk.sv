// Two-context checks of the ALUs and the multiply unit: contexts held, publication and the WAR gate.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_ctx_chk #(
    parameter int UNIT    = 0,
    parameter int LATENCY = 3
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        ds_valid_i,
    input  logic [ 2:0] ds_rob_i,
    input  logic [ 4:0] ds_vd_i,
    input  logic [ 2:0] ds_war_valid_i,
    input  logic [ 8:0] ds_war_rob_i,
    input  logic        ds_first_hold_i,
    input  logic        ex_busy_o,
    input  logic        ex_idle_o,
    input  logic        gr_req_o,
    input  logic        gr_first_o,
    input  logic        gr_wr_en_o,
    input  logic [ 6:0] gr_wr_addr_o,
    input  logic [ 2:0] gr_rob_o,
    input  logic        gr_wr_ok_o,
    input  logic        gr_gnt_i,
    input  logic        cpl_valid_o,
    input  logic [ 4:0] cpl_valid_i,
    input  logic [14:0] cpl_rob_i,
    input  logic        ex_pub_valid_o,
    input  logic [ 2:0] ex_pub_rob_o,
    input  logic [ 5:0] ex_pub_pos_o,
    input  logic        ex_pub_done_valid_o,
    input  logic [ 2:0] ex_pub_done_rob_o,
    input  logic [ 2:0] ex_pub_valid_i,
    input  logic [ 8:0] ex_pub_rob_i,
    input  logic [17:0] ex_pub_pos_i,
    input  logic [ 2:0] ex_pub_done_valid_i,
    input  logic [ 8:0] ex_pub_done_rob_i,
    input  logic        rp_wbkill_i,
    input  logic        flush_i,
    input  logic [ 7:0] open_i,
    input  logic        req_live_i,
    output int          failures_o
);

  localparam int RobDepth = 8;
  localparam int Aligned = 3;

  initial failures_o = 0;

  // CONTEXTS
  a_idle_iff_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_idle_o == (open_i == '0))
  else begin
    $error("ex_idle does not match the instructions held");
    failures_o++;
  end

  a_idle_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_idle_o |-> !ex_busy_o)
  else begin
    $error("idle and busy");
    failures_o++;
  end

  a_two_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(open_i) <= 2)
  else begin
    $error("more than two instructions held");
    failures_o++;
  end

  a_two_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(open_i) == 2 |-> ex_busy_o)
  else begin
    $error("two instructions held and not busy");
    failures_o++;
  end

  // A unit that holds an instruction and requests nothing has a micro-op on its way to
  // write-back or completes, unless a suppressed write-back has frozen it until the flush.
  logic wbkill_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wbkill_seen_q <= 1'b0;
    else if (flush_i) wbkill_seen_q <= 1'b0;
    else if (rp_wbkill_i) wbkill_seen_q <= 1'b1;
  end

  logic [LATENCY:1] granted_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) granted_q <= '0;
    else granted_q <= {granted_q[LATENCY-1:1], gr_gnt_i};
  end

  a_held_makes_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ex_idle_o && !req_live_i && !wbkill_seen_q && !rp_wbkill_i |-> cpl_valid_o || (|granted_q))
  else begin
    $error("instruction held without a request, a micro-op in flight or a completion");
    failures_o++;
  end

  // REQUESTS
  a_wr_ok_without_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_req_o && !gr_wr_en_o |-> gr_wr_ok_o)
  else begin
    $error("gr_wr_ok low for a request without a write");
    failures_o++;
  end

  a_first_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && gr_first_o && gr_wr_en_o && ds_first_hold_i |-> !gr_wr_ok_o)
  else begin
    $error("first micro-op offered past ds_first_hold");
    failures_o++;
  end

  // PUBLICATION
  a_pub_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_pub_valid_o |-> open_i[ex_pub_rob_o] && ex_pub_pos_o <= 6'd32)
  else begin
    $error("published position of an instruction not held");
    failures_o++;
  end

  a_pub_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_pub_done_valid_o |-> ex_pub_valid_o && open_i[ex_pub_done_rob_o] && ex_pub_done_rob_o != ex_pub_rob_o)
  else begin
    $error("finished older instruction published wrongly");
    failures_o++;
  end

  a_pub_sequenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_first_o |-> ex_pub_valid_o && gr_rob_o == ex_pub_rob_o && ex_pub_pos_o < 6'd32)
  else begin
    $error("sequenced request of an instruction other than the published one");
    failures_o++;
  end

  // WAR RECORDS
  // Kept per ROB index from the dispatch bus, cleared by the recorded unit's completion,
  // also in the dispatch cycle.
  logic [RobDepth-1:0][Aligned-1:0] rec_valid_q;
  logic [RobDepth-1:0][Aligned-1:0][2:0] rec_rob_q;
  logic [RobDepth-1:0][4:0] rec_vd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_rob_q <= '0;
      rec_vd_q <= '0;
    end else begin
      for (int e = 0; e < RobDepth; e++) begin
        for (int u = 0; u < Aligned; u++) begin
          if (cpl_valid_i[u] && cpl_rob_i[u*3+:3] == rec_rob_q[e][u]) rec_valid_q[e][u] <= 1'b0;
        end
      end
      if (ds_valid_i) begin
        rec_vd_q[ds_rob_i] <= ds_vd_i;
        for (int u = 0; u < Aligned; u++) begin
          rec_valid_q[ds_rob_i][u] <= ds_war_valid_i[u] && u != UNIT &&
              !(cpl_valid_i[u] && cpl_rob_i[u*3+:3] == ds_war_rob_i[u*3+:3]);
          rec_rob_q[ds_rob_i][u] <= ds_war_rob_i[u*3+:3];
        end
      end
      if (flush_i) rec_valid_q <= '0;
    end
  end

  logic [6:0] rel_eg;
  logic records_pass;
  always_comb begin
    rel_eg = gr_wr_addr_o - {rec_vd_q[gr_rob_o], 2'b00};
    records_pass = 1'b1;
    for (int u = 0; u < Aligned; u++) begin
      if (rec_valid_q[gr_rob_o][u] &&
          !((ex_pub_valid_i[u] && ex_pub_rob_i[u*3+:3] == rec_rob_q[gr_rob_o][u] &&
             {1'b0, ex_pub_pos_i[u*6+:6]} > rel_eg) ||
            (ex_pub_done_valid_i[u] && ex_pub_done_rob_i[u*3+:3] == rec_rob_q[gr_rob_o][u])))
        records_pass = 1'b0;
    end
  end

  a_war_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_first_o && gr_wr_en_o |-> gr_wr_ok_o == records_pass)
  else begin
    $error("gr_wr_ok differs from the WAR records");
    failures_o++;
  end

endmodule
