// AXI4 manager of the lockstep controller: both core ports, AR arbitration, read tracking and the write path.
module rgv_lks_axi (
    clk_i,
    rst_ni,
    ireq_valid_i,
    ireq_ready_o,
    ireq_addr_i,
    irsp_valid_o,
    irsp_data_o,
    irsp_err_o,
    dreq_valid_i,
    dreq_ready_o,
    dreq_addr_i,
    dreq_we_i,
    dreq_be_i,
    dreq_wdata_i,
    drsp_valid_o,
    drsp_data_o,
    drsp_err_o,
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awprot_o,
    m_axi_awvalid_o,
    m_axi_awready_i,
    m_axi_wdata_o,
    m_axi_wstrb_o,
    m_axi_wlast_o,
    m_axi_wvalid_o,
    m_axi_wready_i,
    m_axi_bid_i,
    m_axi_bresp_i,
    m_axi_bvalid_i,
    m_axi_bready_o,
    m_axi_arid_o,
    m_axi_araddr_o,
    m_axi_arlen_o,
    m_axi_arsize_o,
    m_axi_arburst_o,
    m_axi_arprot_o,
    m_axi_arvalid_o,
    m_axi_arready_i,
    m_axi_rid_i,
    m_axi_rdata_i,
    m_axi_rresp_i,
    m_axi_rlast_i,
    m_axi_rvalid_i,
    m_axi_rready_o,
    cmp_fetch_ev_i,
    cmp_data_ev_i,
    rec_src_any_i,
    rec_run_i,
    rec_stop_i,
    rec_fatal_i,
    regs_io_en_i,
    regs_io_base_i,
    regs_io_mask_i,
    parity_err_o,
    drained_o,
    io_open_o,
    st_valid_o,
    st_waddr_o,
    st_be_o,
    st_data_o,
    st_parity_o,
    stb_parity_err_i,
    stb_empty_i,
    stb_full_i,
    stb_busy_i,
    lu_valid_o,
    lu_waddr_o,
    lu_be_o,
    lu_older_o,
    stb_lu_valid_i,
    stb_lu_kind_i,
    stb_lu_data_i,
    stb_lu_hits_i,
    stb_wr_valid_i,
    stb_wr_waddr_i,
    stb_wr_be_i,
    stb_wr_data_i,
    wr_take_o,
    b_valid_o,
    b_resp_o
);

  `include "rgv_lks_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // main core fetch port
  input wire ireq_valid_i;
  output wire ireq_ready_o;
  input wire [LKS_XLEN-1:0] ireq_addr_i;
  output wire irsp_valid_o;
  output wire [LKS_XLEN-1:0] irsp_data_o;
  output wire irsp_err_o;

  // main core data port
  input wire dreq_valid_i;
  output wire dreq_ready_o;
  input wire [LKS_XLEN-1:0] dreq_addr_i;
  input wire dreq_we_i;
  input wire [LKS_BE_W-1:0] dreq_be_i;
  input wire [LKS_XLEN-1:0] dreq_wdata_i;
  output wire drsp_valid_o;
  output wire [LKS_XLEN-1:0] drsp_data_o;
  output wire drsp_err_o;

  // AXI4 manager
  output wire [LKS_AXI_ID_W-1:0] m_axi_awid_o;
  output wire [LKS_XLEN-1:0] m_axi_awaddr_o;
  output wire [7:0] m_axi_awlen_o;
  output wire [2:0] m_axi_awsize_o;
  output wire [1:0] m_axi_awburst_o;
  output wire [2:0] m_axi_awprot_o;
  output wire m_axi_awvalid_o;
  input wire m_axi_awready_i;
  output wire [LKS_XLEN-1:0] m_axi_wdata_o;
  output wire [LKS_BE_W-1:0] m_axi_wstrb_o;
  output wire m_axi_wlast_o;
  output wire m_axi_wvalid_o;
  input wire m_axi_wready_i;
  input wire [LKS_AXI_ID_W-1:0] m_axi_bid_i;
  input wire [1:0] m_axi_bresp_i;
  input wire m_axi_bvalid_i;
  output wire m_axi_bready_o;
  output wire [LKS_AXI_ID_W-1:0] m_axi_arid_o;
  output wire [LKS_XLEN-1:0] m_axi_araddr_o;
  output wire [7:0] m_axi_arlen_o;
  output wire [2:0] m_axi_arsize_o;
  output wire [1:0] m_axi_arburst_o;
  output wire [2:0] m_axi_arprot_o;
  output wire m_axi_arvalid_o;
  input wire m_axi_arready_i;
  input wire [LKS_AXI_ID_W-1:0] m_axi_rid_i;
  input wire [LKS_XLEN-1:0] m_axi_rdata_i;
  input wire [1:0] m_axi_rresp_i;
  input wire m_axi_rlast_i;
  input wire m_axi_rvalid_i;
  output wire m_axi_rready_o;

  // events, recovery and configuration
  input wire cmp_fetch_ev_i;
  input wire cmp_data_ev_i;
  input wire rec_src_any_i;
  input wire rec_run_i;
  input wire rec_stop_i;
  input wire rec_fatal_i;
  input wire regs_io_en_i;
  input wire [LKS_WADDR_W-1:0] regs_io_base_i;
  input wire [LKS_WADDR_W-1:0] regs_io_mask_i;
  output wire parity_err_o;
  output wire drained_o;
  output wire io_open_o;  // one cycle, the first cycle an I/O read is offered on AR

  // store into the store buffer
  output wire st_valid_o;
  output wire [LKS_WADDR_W-1:0] st_waddr_o;
  output wire [LKS_BE_W-1:0] st_be_o;
  output wire [LKS_XLEN-1:0] st_data_o;
  output wire st_parity_o;
  input wire stb_parity_err_i;
  input wire stb_empty_i;
  input wire stb_full_i;
  input wire [LKS_STB_DEPTH-1:0] stb_busy_i;

  // lookup of the read offered on AR
  output wire lu_valid_o;
  output wire [LKS_WADDR_W-1:0] lu_waddr_o;
  output wire [LKS_BE_W-1:0] lu_be_o;
  output wire [LKS_STB_DEPTH-1:0] lu_older_o;
  input wire stb_lu_valid_i;
  input wire [LKS_LOOKUP_W-1:0] stb_lu_kind_i;
  input wire [LKS_XLEN-1:0] stb_lu_data_i;
  input wire [LKS_STB_DEPTH-1:0] stb_lu_hits_i;

  // release of the oldest committed store
  input wire stb_wr_valid_i;
  input wire [LKS_WADDR_W-1:0] stb_wr_waddr_i;
  input wire [LKS_BE_W-1:0] stb_wr_be_i;
  input wire [LKS_XLEN-1:0] stb_wr_data_i;
  output wire wr_take_o;
  output wire b_valid_o;
  output wire [1:0] b_resp_o;

endmodule
