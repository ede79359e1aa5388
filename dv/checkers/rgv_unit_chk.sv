// Unit protocol checks shared by the ALU, multiply and reduction units.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_unit_chk #(
    parameter int LATENCY         = 3,  // grant to write-back, in cycles
    parameter bit REQ_AT_DISPATCH = 1,  // first micro-op requested in the dispatch cycle
    parameter bit WB_VALID_EXACT  = 1,  // wb_valid_i follows every surviving write grant
    parameter bit BUSY_TO_WB      = 1   // busy until the last write-back, one instruction at a time
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         ds_valid_i,
    input  logic         ex_busy_o,
    // read only by a unit that requests in the dispatch cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  9:0] ds_vl_i,
    input  logic [  8:0] ds_vstart_i,
    input  logic [  4:0] ds_prod_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  2:0] ds_rob_i,
    input  logic         gr_req_o,
    input  logic         gr_first_o,
    input  logic [  2:0] gr_rd_en_o,
    input  logic [ 20:0] gr_rd_addr_o,
    input  logic [  2:0] gr_rd_chk_o,
    input  logic         gr_wr_en_o,
    input  logic [  6:0] gr_wr_addr_o,
    input  logic [  2:0] gr_rob_o,
    input  logic [  4:0] gr_prod_o,
    input  logic         gr_gnt_i,
    input  logic         wb_valid_i,
    input  logic [127:0] wb_bmask_o,
    input  logic         sat_valid_o,
    input  logic         cpl_valid_o,
    input  logic [  2:0] cpl_rob_o,
    input  logic         rp_kill_i,
    input  logic         rp_squash_i,
    input  logic         flush_i,
    input  logic         stop_valid_o,
    input  logic [  2:0] stop_rob_o,
    output logic         req_live_o,     // a request, not a staged first micro-op outside its dispatch
    output logic [  7:0] open_o,         // dispatched and not yet completed, by ROB index
    output int           failures_o
);

  localparam int RobDepth = 8;

  initial failures_o = 0;

  // A staged first micro-op is a request only in its dispatch cycle.
  logic req_live;
  assign req_live   = gr_req_o && !(gr_first_o && !ds_valid_i);
  assign req_live_o = req_live;

  a_first_gnt_with_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i && gr_req_o && gr_first_o |-> ds_valid_i)
  else begin
    $error("first micro-op granted without its dispatch");
    failures_o++;
  end

  logic write_grant;
  assign write_grant = req_live && gr_gnt_i && gr_wr_en_o;

  /* verilator lint_off UNUSEDSIGNAL */
  logic ds_work;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ds_work = (ds_vl_i != '0) && ({1'b0, ds_vstart_i} < ds_vl_i);

  // a rewind replaces the request without a grant
  logic rewinding;
  assign rewinding = rp_kill_i || rp_squash_i || flush_i;

  // DISPATCHED AND NOT YET COMPLETED
  logic [RobDepth-1:0] open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= '0;
    else if (flush_i) open_q <= '0;
    else begin
      if (cpl_valid_o) open_q[cpl_rob_o] <= 1'b0;
      if (ds_valid_i) open_q[ds_rob_i] <= 1'b1;
    end
  end
  assign open_o = open_q;

  // WRITE GRANTS ON THEIR WAY TO WRITE-BACK
  // Bit k holds a write granted k+1 cycles ago that is still alive. RD is lost to any
  // rewind, the first execute stage to a kill or flush, and later stages to a flush.
  logic [LATENCY-1:0] write_pipe_q;
  logic [LATENCY-1:1] write_survives;

  always_comb begin
    write_survives    = {(LATENCY - 1) {!flush_i}};
    write_survives[1] = !rewinding;
    write_survives[2] = !rp_kill_i && !flush_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_pipe_q <= '0;
    else write_pipe_q <= {write_pipe_q[LATENCY-2:0] & write_survives, write_grant};
  end

  logic write_due;
  assign write_due = write_pipe_q[LATENCY-1];

  // REQUESTS
  property p_req_held;
    @(posedge clk_i) disable iff (!rst_ni) req_live && !gr_gnt_i && !rewinding |=> req_live && $stable(
        gr_rd_en_o
    ) && $stable(
        gr_rd_addr_o
    ) && $stable(
        gr_rd_chk_o
    ) && $stable(
        gr_wr_en_o
    ) && $stable(
        gr_wr_addr_o
    ) && $stable(
        gr_rob_o
    ) && $stable(
        gr_prod_o
    );
  endproperty
  a_req_held :
  assert property (p_req_held)
  else begin
    $error("request changed or dropped before its grant");
    failures_o++;
  end

  a_gnt_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i |-> req_live)
  else begin
    $error("grant without a request");
    failures_o++;
  end

  a_idle_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ex_busy_o && !(REQ_AT_DISPATCH && ds_valid_i) |-> !req_live)
  else begin
    $error("request from an idle unit without a dispatch");
    failures_o++;
  end

  a_dispatch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i |-> !ex_busy_o)
  else begin
    $error("dispatch while busy");
    failures_o++;
  end

  // FIRST REQUEST IN THE DISPATCH CYCLE
  if (REQ_AT_DISPATCH) begin : g_dispatch_request
    a_dispatch_requests :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ds_valid_i && ds_work |-> req_live && gr_rob_o == ds_rob_i && gr_prod_o == ds_prod_i)
    else begin
      $error("no request for the first micro-op in the dispatch cycle");
      failures_o++;
    end

    a_empty_no_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i && !ds_work |-> !req_live)
    else begin
      $error("request for an instruction with nothing to write");
      failures_o++;
    end
  end

  // A unit of one instruction holds it until the last micro-op has left the first execute
  // stage. A unit with two contexts takes the next one after the last grant instead.
  if (BUSY_TO_WB) begin : g_busy_to_wb
    a_busy_while_in_rd :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i && !flush_i |=> ex_busy_o)
    else begin
      $error("idle with a micro-op in RD");
      failures_o++;
    end

    a_busy_while_in_ex :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gr_gnt_i && !flush_i ##1 !flush_i |=> ex_busy_o)
    else begin
      $error("idle with a micro-op in EX");
      failures_o++;
    end
  end

  // COMPLETION ORDER
  // Completions leave the unit in the order of its dispatches.
  logic [RobDepth*3-1:0] order_q;
  logic [3:0] order_count_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      order_count_q <= '0;
    end else if (flush_i) begin
      order_count_q <= '0;
    end else begin
      logic [RobDepth*3-1:0] order;
      logic [3:0] count;
      order = order_q;
      count = order_count_q;
      if (cpl_valid_o && count != 0) begin
        order = order >> 3;
        count = count - 4'd1;
      end
      if (ds_valid_i && count < 4'(RobDepth)) begin
        order[count*3+:3] = ds_rob_i;
        count = count + 4'd1;
      end
      order_q <= order;
      order_count_q <= count;
    end
  end

  a_cpl_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o |-> order_count_q != 0 && cpl_rob_o == order_q[2:0])
  else begin
    $error("completion out of dispatch order");
    failures_o++;
  end

  // WRITE-BACK TIMING
  if (WB_VALID_EXACT) begin : g_wb_arrival
    a_wb_after_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_due |-> wb_valid_i)
    else begin
      $error("no write-back %0d cycles after a write grant", LATENCY);
      failures_o++;
    end
  end

  a_wb_only_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> write_due)
  else begin
    $error("write-back without a write grant %0d cycles earlier", LATENCY);
    failures_o++;
  end

  a_bmask_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_bmask_o != '0 |-> wb_valid_i)
  else begin
    $error("bit mask outside a write-back cycle");
    failures_o++;
  end

  a_sat_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_valid_o |-> wb_valid_i)
  else begin
    $error("saturation report outside a write-back cycle");
    failures_o++;
  end

  // REPLAY AND FLUSH
  a_no_grant_in_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_squash_i |-> !gr_gnt_i)
  else begin
    $error("grant in a squash cycle");
    failures_o++;
  end

  // A kill takes the micro-op in the first execute stage, two cycles after its grant.
  a_killed_no_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_kill_i |-> ##(LATENCY - 2) !wb_valid_i && wb_bmask_o == '0 && !sat_valid_o)
  else begin
    $error("write-back of a killed micro-op");
    failures_o++;
  end

  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |=> !ex_busy_o && !cpl_valid_o && wb_bmask_o == '0 && !stop_valid_o &&
      ((REQ_AT_DISPATCH && ds_valid_i) || !req_live))
  else begin
    $error("flush left the unit busy, requesting, writing or completing");
    failures_o++;
  end

  a_stop_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_valid_o |-> open_q[stop_rob_o])
  else begin
    $error("stop point of an instruction not in flight");
    failures_o++;
  end

  // COMPLETION
  a_cpl_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> open_q[cpl_rob_o])
  else begin
    $error("completion of an instruction not in flight");
    failures_o++;
  end

endmodule
