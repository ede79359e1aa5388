// Bound checker of the reduction and permute unit: request handshake, write-back timing and completions.
module rgv_rdp_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         ds_valid_i,
    input logic         ex_busy_o,
    input logic [  2:0] ds_rob_i,
    input logic         gr_req_o,
    input logic [  2:0] gr_rd_en_o,
    input logic [ 20:0] gr_rd_addr_o,
    input logic [  2:0] gr_rd_chk_o,
    input logic         gr_wr_en_o,
    input logic [  6:0] gr_wr_addr_o,
    input logic [  2:0] gr_rob_o,
    input logic [  4:0] gr_prod_o,
    input logic         gr_gnt_i,
    input logic [127:0] wb_bmask_o,
    input logic         sat_valid_o,
    input logic         cpl_valid_o,
    input logic [  2:0] cpl_rob_o,
    input logic         wb_valid_q,
    input logic         rp_kill_i,
    input logic         rp_squash_i,
    input logic         flush_i,
    input logic         stop_valid_o,
    input logic [  2:0] stop_rob_o
);

  localparam int LAT = 3;
  localparam int ROBS = 8;

  // Failed properties so far, read by the testbench at the end of each test.
  int failures = 0;

  // OUTSTANDING INSTRUCTIONS
  // Completions may come out of dispatch order (an instruction with nothing to
  // do completes at once), so one bit per ROB index is kept.
  logic [ROBS-1:0] open_q;
  logic [ROBS-1:0] open_set;
  logic [ROBS-1:0] open_clr;

  always_comb begin
    open_set = '0;
    open_clr = '0;
    if (ds_valid_i) open_set[ds_rob_i] = 1'b1;
    if (cpl_valid_o) open_clr[cpl_rob_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= '0;
    else if (flush_i) open_q <= '0;
    else open_q <= (open_q & ~open_clr) | open_set;
  end

  // last write grant, for the own-write read check
  logic       wr_gnt_q;
  logic [6:0] wr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_gnt_q  <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      wr_gnt_q  <= gr_req_o && gr_gnt_i && gr_wr_en_o;
      wr_addr_q <= gr_wr_addr_o;
    end
  end

  // a rewind replaces the request without a grant
  wire rewinding = rp_kill_i || rp_squash_i || flush_i;
  wire write_grant = gr_req_o && gr_gnt_i && gr_wr_en_o;

  wire [42:0] req_fields = {
    gr_rd_en_o, gr_rd_addr_o, gr_rd_chk_o, gr_wr_en_o, gr_wr_addr_o, gr_rob_o, gr_prod_o
  };

  // The asynchronous reset also disables the properties, which Verilator
  // reports as a reset used both ways.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && !gr_gnt_i && !rewinding |=> gr_req_o && $stable(
      req_fields
  ))
  else begin
    $error("request changed or dropped before its grant");
    failures++;
  end

  a_gnt_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i |-> gr_req_o)
  else begin
    $error("grant without a request");
    failures++;
  end

  a_dispatch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i |-> !ex_busy_o)
  else begin
    $error("dispatch while busy");
    failures++;
  end

  a_idle_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ex_busy_o |-> !gr_req_o)
  else begin
    $error("request while not busy");
    failures++;
  end

  a_busy_after_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i && !flush_i |=> ex_busy_o)
  else begin
    $error("not busy in the cycle after dispatch");
    failures++;
  end

  a_req_something :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o |-> gr_rd_en_o != 3'b000 || gr_wr_en_o)
  else begin
    $error("micro-op that neither reads nor writes");
    failures++;
  end

  a_no_slot2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_req_o |-> !gr_rd_en_o[2])
  else begin
    $error("read of operand slot 2");
    failures++;
  end

  // A slide-down may overlap vd and vs2. Reading an element group whose write
  // was granted one cycle earlier would read it before that write lands.
  a_no_read_after_own_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_req_o && wr_gnt_q |->
      !(gr_rd_en_o[0] && gr_rd_addr_o[6:0] == wr_addr_q) &&
      !(gr_rd_en_o[1] && gr_rd_addr_o[13:7] == wr_addr_q))
  else begin
    $error("read of an element group whose own write is still ahead");
    failures++;
  end

  // WRITE-BACK TIMING
  // A write grant reaches write-back unless RD is squashed or EX killed on the way.
  a_wb_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_grant ##1 !rewinding ##1 !rp_kill_i && !flush_i |=> wb_valid_q)
  else begin
    $error("no write-back three cycles after a write grant");
    failures++;
  end

  a_wb_only_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_q |-> $past(
      write_grant, LAT
  ) && !$past(
      rewinding, LAT - 1
  ) && !$past(
      rp_kill_i || flush_i, 1
  ))
  else begin
    $error("write-back without a write grant three cycles earlier");
    failures++;
  end

  a_bmask_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_bmask_o != '0 |-> wb_valid_q)
  else begin
    $error("bit mask outside a write-back cycle");
    failures++;
  end

  a_no_sat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sat_valid_o)
  else begin
    $error("saturation report from a unit without saturating operations");
    failures++;
  end

  // REPLAY AND FLUSH
  a_no_grant_in_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_squash_i |-> !gr_gnt_i)
  else begin
    $error("grant in a squash cycle");
    failures++;
  end

  a_killed_no_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rp_kill_i |=> wb_bmask_o == '0 && !wb_valid_q)
  else begin
    $error("write-back of a killed micro-op");
    failures++;
  end

  // The unit holds its instruction until the last micro-op has left EX.
  a_busy_while_in_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_gnt_i && !flush_i |=> ex_busy_o)
  else begin
    $error("idle with a micro-op in RD");
    failures++;
  end

  a_busy_while_in_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gr_gnt_i && !flush_i ##1 !flush_i |=> ex_busy_o)
  else begin
    $error("idle with a micro-op in EX");
    failures++;
  end

  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |=> !ex_busy_o && !gr_req_o && !cpl_valid_o && wb_bmask_o == '0 && !stop_valid_o)
  else begin
    $error("flush left the unit busy, requesting, writing or completing");
    failures++;
  end

  a_stop_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_valid_o |-> open_q[stop_rob_o])
  else begin
    $error("stop point of an instruction not in flight");
    failures++;
  end

  // COMPLETION
  a_cpl_dispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> open_q[cpl_rob_o])
  else begin
    $error("completion of an instruction that is not outstanding");
    failures++;
  end

  a_dispatch_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i |-> !open_q[ds_rob_i])
  else begin
    $error("dispatch of a ROB index that is still outstanding");
    failures++;
  end

  a_req_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gr_req_o |-> open_q[gr_rob_o])
  else begin
    $error("request for an instruction that is not outstanding");
    failures++;
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rgv_rdp rgv_rdp_chk u_rdp_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ds_valid_i  (ds_valid_i),
    .ex_busy_o   (ex_busy_o),
    .ds_rob_i    (ds_rob_i),
    .gr_req_o    (gr_req_o),
    .gr_rd_en_o  (gr_rd_en_o),
    .gr_rd_addr_o(gr_rd_addr_o),
    .gr_rd_chk_o (gr_rd_chk_o),
    .gr_wr_en_o  (gr_wr_en_o),
    .gr_wr_addr_o(gr_wr_addr_o),
    .gr_rob_o    (gr_rob_o),
    .gr_prod_o   (gr_prod_o),
    .gr_gnt_i    (gr_gnt_i),
    .wb_bmask_o  (wb_bmask_o),
    .sat_valid_o (sat_valid_o),
    .cpl_valid_o (cpl_valid_o),
    .cpl_rob_o   (cpl_rob_o),
    .wb_valid_q  (wb_valid_q),
    .rp_kill_i   (rp_kill_i),
    .rp_squash_i (rp_squash_i),
    .flush_i     (flush_i),
    .stop_valid_o(stop_valid_o),
    .stop_rob_o  (stop_rob_o)
);
