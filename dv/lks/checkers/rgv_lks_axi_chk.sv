// AXI4 rules, core port handshakes and the I/O release of the AXI manager.

// The properties sample rst_ni through disable iff while the design resets
// asynchronously, which Verilator reports as a mixed use of one net.
/* verilator lint_off SYNCASYNCNET */
module rgv_lks_axi_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ireq_valid_i,
    input logic        ireq_ready_o,
    input logic        irsp_valid_o,
    input logic        irsp_err_o,
    input logic        dreq_valid_i,
    input logic        dreq_ready_o,
    input logic        dreq_we_i,
    input logic        drsp_valid_o,
    input logic [31:0] drsp_data_o,
    input logic        drsp_err_o,
    input logic        m_axi_awid_o,
    input logic [31:0] m_axi_awaddr_o,
    input logic [ 7:0] m_axi_awlen_o,
    input logic [ 2:0] m_axi_awsize_o,
    input logic [ 1:0] m_axi_awburst_o,
    input logic [ 2:0] m_axi_awprot_o,
    input logic        m_axi_awvalid_o,
    input logic        m_axi_awready_i,
    input logic [31:0] m_axi_wdata_o,
    input logic [ 3:0] m_axi_wstrb_o,
    input logic        m_axi_wlast_o,
    input logic        m_axi_wvalid_o,
    input logic        m_axi_wready_i,
    input logic        m_axi_bvalid_i,
    input logic        m_axi_bready_o,
    input logic        m_axi_arid_o,
    input logic [31:0] m_axi_araddr_o,
    input logic [ 7:0] m_axi_arlen_o,
    input logic [ 2:0] m_axi_arsize_o,
    input logic [ 1:0] m_axi_arburst_o,
    input logic [ 2:0] m_axi_arprot_o,
    input logic        m_axi_arvalid_o,
    input logic        m_axi_arready_i,
    input logic        m_axi_rid_i,
    input logic        m_axi_rlast_i,
    input logic        m_axi_rvalid_i,
    input logic        m_axi_rready_o,
    input logic        rec_src_any_i,
    input logic        rec_run_i,
    input logic        rec_stop_i,
    input logic        rec_fatal_i,
    input logic        io_open_o,
    input logic        drained_o,
    input logic        parity_err_o,
    input logic        wr_take_o,
    input logic        ar_differ,
    input logic        aw_differ,
    input logic        w_differ,
    input logic        track_differ,
    input logic        fetch_differ,
    input logic        data_differ
);

  `include "rgv_lks_defs.vh"

  // TESTBENCH SWITCHES
  // The testbench sets these around a deposit that breaks the check on purpose.
  bit copy_upset = '0;  // a deposit into one copy, until the copies agree again
  bit parity_upset = '0;  // a deposit past the parity source, until the rollback it starts has resumed

  // VALID HELD AND PAYLOAD STABLE
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o, m_axi_arprot_o}
  ))
  else $error("AR withdrawn or changed before ARREADY");

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o, m_axi_awprot_o}
  ))
  else $error("AW withdrawn or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ))
  else $error("W withdrawn or changed before WREADY");

  // SINGLE BEATS
  a_ar_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> m_axi_arlen_o == 8'd0 && m_axi_arburst_o == LKS_AXI_BURST_INCR &&
      m_axi_arprot_o == (m_axi_arid_o == 1'(LKS_AXI_ID_FETCH) ? LKS_AXI_PROT_FETCH : LKS_AXI_PROT_DATA))
  else $error("AR is not a single beat");

  // Only an I/O load reads less than a word, naturally aligned.
  a_ar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> m_axi_arsize_o == LKS_AXI_SIZE_WORD ? m_axi_araddr_o[1:0] == 2'b00 :
      m_axi_arid_o == 1'(LKS_AXI_ID_DATA) &&
      (m_axi_arsize_o == 3'd1 ? m_axi_araddr_o[0] == 1'b0 : m_axi_arsize_o == 3'd0))
  else $error("AR size and address do not fit");

  a_aw_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> m_axi_awlen_o == 8'd0 && m_axi_awsize_o == LKS_AXI_SIZE_WORD &&
      m_axi_awburst_o == LKS_AXI_BURST_INCR && m_axi_awaddr_o[1:0] == 2'b00 &&
      m_axi_awid_o == 1'(LKS_AXI_ID_WRITE) && m_axi_awprot_o == LKS_AXI_PROT_DATA)
  else $error("AW is not a single aligned word beat");

  a_w_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o |-> m_axi_wlast_o && m_axi_wstrb_o != 4'b0000)
  else $error("W is not a single last beat with a strobe");

  a_r_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> m_axi_rlast_i)
  else $error("R beat without RLAST");

  a_ready_out_of_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rready_o && m_axi_bready_o)
  else $error("RREADY or BREADY low out of reset");

  // OUTSTANDING TRANSACTIONS
  wire ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  wire r_fire = m_axi_rvalid_i && m_axi_rready_o;
  wire aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  wire w_fire = m_axi_wvalid_o && m_axi_wready_i;
  wire b_fire = m_axi_bvalid_i && m_axi_bready_o;
  int reads_out[2];
  int aw_sent;
  int w_sent;
  int b_seen;
  int taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out <= '{0, 0};
      aw_sent <= 0;
      w_sent <= 0;
      b_seen <= 0;
      taken <= 0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        reads_out[id] <= reads_out[id] + int'(ar_fire && m_axi_arid_o == 1'(id)) -
            int'(r_fire && m_axi_rid_i == 1'(id));
      end
      aw_sent <= aw_sent + int'(aw_fire);
      w_sent  <= w_sent + int'(w_fire);
      b_seen  <= b_seen + int'(b_fire);
      taken   <= taken + int'(wr_take_o);
    end
  end

  a_reads_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_out[0] <= 4 && reads_out[1] <= 4 && reads_out[0] + reads_out[1] <= LKS_RD_OUTSTANDING)
  else $error("more reads outstanding than allowed: %0d and %0d", reads_out[0], reads_out[1]);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> reads_out[m_axi_rid_i] > 0)
  else $error("R beat for an ID with no read outstanding");

  a_writes_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_sent - b_seen <= LKS_WR_OUTSTANDING && w_sent - b_seen <= LKS_WR_OUTSTANDING)
  else $error("more than four writes outstanding");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> aw_sent > b_seen && w_sent > b_seen)
  else $error("B response before its AW and W");

  // Every taken store goes out exactly once on AW and once on W.
  a_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_sent <= taken && w_sent <= taken && taken - aw_sent <= 1 && taken - w_sent <= 1 &&
      (taken - aw_sent == 1) == m_axi_awvalid_o && (taken - w_sent == 1) == m_axi_wvalid_o)
  else $error("store not written exactly once: %0d taken, %0d AW, %0d W", taken, aw_sent, w_sent);

  a_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drained_o |-> !m_axi_arvalid_o && reads_out[0] == 0 && reads_out[1] == 0)
  else $error("drained with a read outstanding");

  // CORE PORTS
  // Requests are counted from acceptance to response, at most four a port.
  wire i_fire = ireq_valid_i && ireq_ready_o;
  wire d_fire = dreq_valid_i && dreq_ready_o;
  int fetch_out;
  int data_out;
  bit data_we[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_out <= 0;
      data_out  <= 0;
      data_we.delete();
    end else if (rec_stop_i) begin
      fetch_out <= 0;
      data_out  <= 0;
      data_we.delete();
    end else begin
      fetch_out <= fetch_out + int'(i_fire) - int'(irsp_valid_o);
      data_out  <= data_out + int'(d_fire) - int'(drsp_valid_o);
      if (drsp_valid_o && data_we.size() > 0) void'(data_we.pop_front());
      if (d_fire) data_we.push_back(dreq_we_i);
    end
  end

  a_ready_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ireq_ready_o || dreq_ready_o) |-> rec_run_i && !rec_fatal_i)
  else $error("core port ready while not running");

  a_response_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (irsp_valid_o || drsp_valid_o) |-> rec_run_i && !rec_fatal_i)
  else $error("response offered while not running");

  a_port_limits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_out <= LKS_PORT_OUTSTANDING && data_out <= LKS_PORT_OUTSTANDING)
  else $error("more than four requests outstanding on a core port");

  a_fetch_response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irsp_valid_o |-> fetch_out > 0)
  else $error("fetch response without a request");

  a_data_response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drsp_valid_o |-> data_out > 0)
  else $error("data response without a request");

  a_store_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drsp_valid_o && data_we.size() > 0 && data_we[0] |-> drsp_data_o == '0 && !drsp_err_o)
  else $error("store response with data or an error");

  a_fetch_err_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({irsp_valid_o, irsp_err_o}))
  else $error("fetch response unknown");

  // I/O RELEASE AND STOP
  // An I/O read goes on AR only with no rollback source flagged, because it
  // cannot be withdrawn, and no read goes on AR for the first time in a stop.
  a_io_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      io_open_o |-> m_axi_arvalid_o && !$past(rec_src_any_i) && !$past(rec_stop_i))
  else $error("I/O read released without its conditions");

  a_no_new_read_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && rec_stop_i |-> $past(m_axi_arvalid_o && !m_axi_arready_i))
  else $error("read offered on AR for the first time in the stop cycle");

  // STORED COPIES AND PATH PARITY
  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || copy_upset)
      !ar_differ && !aw_differ && !w_differ && !track_differ && !fetch_differ && !data_differ)
  else $error("AXI payload or read-path copies disagree");

  a_no_parity_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni || parity_upset) !parity_err_o)
  else $error("path parity error");

endmodule

bind rgv_lks_axi rgv_lks_axi_chk u_axi_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ireq_valid_i   (ireq_valid_i),
    .ireq_ready_o   (ireq_ready_o),
    .irsp_valid_o   (irsp_valid_o),
    .irsp_err_o     (irsp_err_o),
    .dreq_valid_i   (dreq_valid_i),
    .dreq_ready_o   (dreq_ready_o),
    .dreq_we_i      (dreq_we_i),
    .drsp_valid_o   (drsp_valid_o),
    .drsp_data_o    (drsp_data_o),
    .drsp_err_o     (drsp_err_o),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .rec_src_any_i  (rec_src_any_i),
    .rec_run_i      (rec_run_i),
    .rec_stop_i     (rec_stop_i),
    .rec_fatal_i    (rec_fatal_i),
    .io_open_o      (io_open_o),
    .drained_o      (drained_o),
    .parity_err_o   (parity_err_o),
    .wr_take_o      (wr_take_o),
    .ar_differ      (ar_differ),
    .aw_differ      (aw_differ),
    .w_differ       (w_differ),
    .track_differ   (track_differ),
    .fetch_differ   (u_fetch.port_control_differ),
    .data_differ    (u_data.port_control_differ)
);
