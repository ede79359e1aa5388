// AXI4 manager of the lockstep controller: both core ports, AR arbitration, read tracking and the write path.
`include "rgv_lks_widths.vh"

module rgv_lks_axi (
    input wire clk_i,
    input wire rst_ni,

    // main core fetch port
    input  wire                 ireq_valid_i,
    output wire                 ireq_ready_o,
    input  wire [`LKS_XLEN-1:0] ireq_addr_i,
    output wire                 irsp_valid_o,
    output wire [`LKS_XLEN-1:0] irsp_data_o,
    output wire                 irsp_err_o,

    // main core data port
    input  wire                 dreq_valid_i,
    output wire                 dreq_ready_o,
    input  wire [`LKS_XLEN-1:0] dreq_addr_i,
    input  wire                 dreq_we_i,
    input  wire [`LKS_BE_W-1:0] dreq_be_i,
    input  wire [`LKS_XLEN-1:0] dreq_wdata_i,
    output wire                 drsp_valid_o,
    output wire [`LKS_XLEN-1:0] drsp_data_o,
    output wire                 drsp_err_o,

    // AXI4 manager
    output wire [`LKS_AXI_ID_W-1:0] m_axi_awid_o,
    output wire [    `LKS_XLEN-1:0] m_axi_awaddr_o,
    output wire [              7:0] m_axi_awlen_o,
    output wire [              2:0] m_axi_awsize_o,
    output wire [              1:0] m_axi_awburst_o,
    output wire [              2:0] m_axi_awprot_o,
    output wire                     m_axi_awvalid_o,
    input  wire                     m_axi_awready_i,
    output wire [    `LKS_XLEN-1:0] m_axi_wdata_o,
    output wire [    `LKS_BE_W-1:0] m_axi_wstrb_o,
    output wire                     m_axi_wlast_o,
    output wire                     m_axi_wvalid_o,
    input  wire                     m_axi_wready_i,
    // Every write has the same ID, every beat is the last, and OKAY or EXOKAY
    // differ only in bit 0, so these bits are left to the AXI checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LKS_AXI_ID_W-1:0] m_axi_bid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              1:0] m_axi_bresp_i,
    input  wire                     m_axi_bvalid_i,
    output wire                     m_axi_bready_o,
    output wire [`LKS_AXI_ID_W-1:0] m_axi_arid_o,
    output wire [    `LKS_XLEN-1:0] m_axi_araddr_o,
    output wire [              7:0] m_axi_arlen_o,
    output wire [              2:0] m_axi_arsize_o,
    output wire [              1:0] m_axi_arburst_o,
    output wire [              2:0] m_axi_arprot_o,
    output wire                     m_axi_arvalid_o,
    input  wire                     m_axi_arready_i,
    input  wire [`LKS_AXI_ID_W-1:0] m_axi_rid_i,
    input  wire [    `LKS_XLEN-1:0] m_axi_rdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              1:0] m_axi_rresp_i,
    input  wire                     m_axi_rlast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     m_axi_rvalid_i,
    output wire                     m_axi_rready_o,

    // events, recovery and configuration
    input wire cmp_fetch_ev_i,
    input wire cmp_data_ev_i,
    input wire rec_src_any_i,
    input wire rec_run_i,
    input wire rec_stop_i,
    input wire rec_fatal_i,
    input wire regs_io_en_i,
    input wire [`LKS_WADDR_W-1:0] regs_io_base_i,
    input wire [`LKS_WADDR_W-1:0] regs_io_mask_i,
    output wire parity_err_o,
    output wire drained_o,
    output wire io_open_o,  // one cycle, the first cycle an I/O read is offered on AR

    // store into the store buffer
    output wire                      st_valid_o,
    output wire [  `LKS_WADDR_W-1:0] st_waddr_o,
    output wire [     `LKS_BE_W-1:0] st_be_o,
    output wire [     `LKS_XLEN-1:0] st_data_o,
    output wire                      st_parity_o,
    input  wire                      stb_parity_err_i,
    input  wire                      stb_full_i,
    input  wire [`LKS_STB_DEPTH-1:0] stb_busy_i,

    // lookup of the read offered on AR
    output wire                      lu_valid_o,
    output wire [  `LKS_WADDR_W-1:0] lu_waddr_o,
    output wire [     `LKS_BE_W-1:0] lu_be_o,
    output wire [`LKS_STB_DEPTH-1:0] lu_older_o,
    input  wire                      stb_lu_valid_i,
    input  wire [ `LKS_LOOKUP_W-1:0] stb_lu_kind_i,
    input  wire [     `LKS_XLEN-1:0] stb_lu_data_i,
    input  wire [`LKS_STB_DEPTH-1:0] stb_lu_hits_i,

    // release of the oldest committed store
    input  wire                    stb_wr_valid_i,
    input  wire [`LKS_WADDR_W-1:0] stb_wr_waddr_i,
    input  wire [   `LKS_BE_W-1:0] stb_wr_be_i,
    input  wire [   `LKS_XLEN-1:0] stb_wr_data_i,
    output wire                    wr_take_o,
    output wire                    b_valid_o,
    output wire [             1:0] b_resp_o
);

  `include "rgv_lks_defs.vh"

  localparam integer PORTS = 2;  // fetch (ARID 0), data (ARID 1)
  localparam integer SLOT_W = LKS_SLOT_W;
  localparam integer FLIGHT = LKS_PORT_OUTSTANDING;  // reads in flight per ID
  localparam integer FLIGHT_W = 2;
  localparam integer FLIGHT_CNT_W = 3;
  localparam [FLIGHT_CNT_W-1:0] FLIGHT_TOP = FLIGHT[FLIGHT_CNT_W-1:0];
  localparam [2:0] SIZE_BYTE = 3'd0;
  localparam [2:0] SIZE_HALF = 3'd1;

  // VOTED TRACKING LAYOUT
  // Per ID in bits 19P+18:19P: {count, write and read pointers, drop flags,
  // slots}, then the lookup stage, the result stage, the last port and the
  // first-cycle flags of the AR payload.
  localparam integer FL_DROP = FLIGHT * SLOT_W;
  localparam integer FL_RD = FL_DROP + FLIGHT;
  localparam integer FL_WR = FL_RD + FLIGHT_W;
  localparam integer FL_CNT = FL_WR + FLIGHT_W;
  localparam integer FL_W = FL_CNT + FLIGHT_CNT_W;
  localparam integer LU_VALID = PORTS * FL_W;
  localparam integer LU_PORT = LU_VALID + 1;
  localparam integer LU_SLOT = LU_PORT + 1;
  localparam integer LU_FLIGHT = LU_SLOT + SLOT_W;
  localparam integer LU_OLDER = LU_FLIGHT + FLIGHT_W;
  localparam integer RES_VALID = LU_OLDER + LKS_STB_DEPTH;
  localparam integer RES_PORT = RES_VALID + 1;
  localparam integer RES_SLOT = RES_PORT + 1;
  localparam integer RES_FLIGHT = RES_SLOT + SLOT_W;
  localparam integer LAST_PORT = RES_FLIGHT + FLIGHT_W;
  localparam integer AR_FIRST = LAST_PORT + 1;
  localparam integer IO_FIRST = AR_FIRST + 1;
  localparam integer TRACK_W = IO_FIRST + 1;

  // VOTED PAYLOAD LAYOUT
  // AR: {valid, id, I/O, parity, byte enables, word address}
  // AW: {valid, word address}
  // W: {valid, strobes, data}
  localparam integer AR_W = 1 + LKS_AXI_ID_W + 2 + LKS_BE_W + LKS_WADDR_W;
  localparam integer AW_W = 1 + LKS_WADDR_W;
  localparam integer W_W = 1 + LKS_BE_W + LKS_XLEN;

  // CORE PORTS
  wire [PORTS-1:0] port_cand_valid;
  wire [PORTS-1:0] port_cand_io;
  wire [SLOT_W-1:0] port_cand_slot[0:PORTS-1];
  wire [LKS_WADDR_W-1:0] port_cand_waddr[0:PORTS-1];
  wire [LKS_BE_W-1:0] port_cand_be[0:PORTS-1];
  wire [PORTS-1:0] port_cand_parity;
  wire [LKS_STB_DEPTH-1:0] port_cand_older[0:PORTS-1];
  wire [PORTS-1:0] port_grant;
  wire [PORTS-1:0] port_lu_valid;
  wire [PORTS-1:0] port_r_valid;
  wire [PORTS-1:0] port_r_done;
  wire [PORTS-1:0] port_req_parity_err;
  wire [PORTS-1:0] port_rsp_parity_err;

  // Parts of the shared bus that the fetch port never drives.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fetch_st_valid;
  wire [LKS_WADDR_W-1:0] fetch_st_waddr;
  wire [LKS_BE_W-1:0] fetch_st_be;
  wire [LKS_XLEN-1:0] fetch_st_data;
  wire fetch_st_parity;
  /* verilator lint_on UNUSEDSIGNAL */

  // VOTED READ TRACKING
  wire [TRACK_W-1:0] track;
  reg [TRACK_W-1:0] track_d;
  wire lu_valid = track[LU_VALID];  // first cycle on AR of a read that looks up
  wire lu_port = track[LU_PORT];
  wire [SLOT_W-1:0] lu_slot = track[LU_SLOT+:SLOT_W];
  wire [FLIGHT_W-1:0] lu_flight = track[LU_FLIGHT+:FLIGHT_W];
  wire [LKS_STB_DEPTH-1:0] lu_older = track[LU_OLDER+:LKS_STB_DEPTH];
  wire res_valid = track[RES_VALID];  // the lookup result arrives this cycle
  wire res_port = track[RES_PORT];
  wire [SLOT_W-1:0] res_slot = track[RES_SLOT+:SLOT_W];
  wire [FLIGHT_W-1:0] res_flight = track[RES_FLIGHT+:FLIGHT_W];
  wire last_port = track[LAST_PORT];  // port that took AR last
  wire ar_first = track[AR_FIRST];  // first cycle of a payload on AR
  wire io_first = track[IO_FIRST];

  wire r_fire = m_axi_rvalid_i && m_axi_rready_o;
  wire [SLOT_W-1:0] r_slot;
  wire r_err = m_axi_rresp_i[1];
  wire r_parity = ^{m_axi_rdata_i, r_err};

  rgv_lks_axi_port u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(ireq_valid_i),
      .req_ready_o(ireq_ready_o),
      .req_addr_i(ireq_addr_i),
      .req_we_i(1'b0),
      .req_be_i({LKS_BE_W{1'b1}}),
      .req_wdata_i({LKS_XLEN{1'b0}}),
      .rsp_valid_o(irsp_valid_o),
      .rsp_data_o(irsp_data_o),
      .rsp_err_o(irsp_err_o),
      .ev_i(cmp_fetch_ev_i),
      .rec_src_any_i(rec_src_any_i),
      .rec_run_i(rec_run_i),
      .rec_stop_i(rec_stop_i),
      .rec_fatal_i(rec_fatal_i),
      .io_en_i(regs_io_en_i),
      .io_base_i(regs_io_base_i),
      .io_mask_i(regs_io_mask_i),
      .stb_full_i(1'b0),
      .stb_busy_i(stb_busy_i),
      .st_valid_o(fetch_st_valid),
      .st_waddr_o(fetch_st_waddr),
      .st_be_o(fetch_st_be),
      .st_data_o(fetch_st_data),
      .st_parity_o(fetch_st_parity),
      .cand_valid_o(port_cand_valid[LKS_AXI_ID_FETCH]),
      .cand_io_o(port_cand_io[LKS_AXI_ID_FETCH]),
      .cand_slot_o(port_cand_slot[LKS_AXI_ID_FETCH]),
      .cand_waddr_o(port_cand_waddr[LKS_AXI_ID_FETCH]),
      .cand_be_o(port_cand_be[LKS_AXI_ID_FETCH]),
      .cand_parity_o(port_cand_parity[LKS_AXI_ID_FETCH]),
      .cand_older_o(port_cand_older[LKS_AXI_ID_FETCH]),
      .grant_i(port_grant[LKS_AXI_ID_FETCH]),
      .lu_valid_i(port_lu_valid[LKS_AXI_ID_FETCH]),
      .lu_slot_i(res_slot),
      .lu_kind_i(stb_lu_kind_i),
      .lu_data_i(stb_lu_data_i),
      .lu_hits_i(stb_lu_hits_i),
      .r_valid_i(port_r_valid[LKS_AXI_ID_FETCH]),
      .r_done_i(port_r_done[LKS_AXI_ID_FETCH]),
      .r_slot_i(r_slot),
      .r_data_i(m_axi_rdata_i),
      .r_err_i(r_err),
      .r_parity_i(r_parity),
      .req_parity_err_o(port_req_parity_err[LKS_AXI_ID_FETCH]),
      .rsp_parity_err_o(port_rsp_parity_err[LKS_AXI_ID_FETCH])
  );

  rgv_lks_axi_port u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(dreq_valid_i),
      .req_ready_o(dreq_ready_o),
      .req_addr_i(dreq_addr_i),
      .req_we_i(dreq_we_i),
      .req_be_i(dreq_be_i),
      .req_wdata_i(dreq_wdata_i),
      .rsp_valid_o(drsp_valid_o),
      .rsp_data_o(drsp_data_o),
      .rsp_err_o(drsp_err_o),
      .ev_i(cmp_data_ev_i),
      .rec_src_any_i(rec_src_any_i),
      .rec_run_i(rec_run_i),
      .rec_stop_i(rec_stop_i),
      .rec_fatal_i(rec_fatal_i),
      .io_en_i(regs_io_en_i),
      .io_base_i(regs_io_base_i),
      .io_mask_i(regs_io_mask_i),
      .stb_full_i(stb_full_i),
      .stb_busy_i(stb_busy_i),
      .st_valid_o(st_valid_o),
      .st_waddr_o(st_waddr_o),
      .st_be_o(st_be_o),
      .st_data_o(st_data_o),
      .st_parity_o(st_parity_o),
      .cand_valid_o(port_cand_valid[LKS_AXI_ID_DATA]),
      .cand_io_o(port_cand_io[LKS_AXI_ID_DATA]),
      .cand_slot_o(port_cand_slot[LKS_AXI_ID_DATA]),
      .cand_waddr_o(port_cand_waddr[LKS_AXI_ID_DATA]),
      .cand_be_o(port_cand_be[LKS_AXI_ID_DATA]),
      .cand_parity_o(port_cand_parity[LKS_AXI_ID_DATA]),
      .cand_older_o(port_cand_older[LKS_AXI_ID_DATA]),
      .grant_i(port_grant[LKS_AXI_ID_DATA]),
      .lu_valid_i(port_lu_valid[LKS_AXI_ID_DATA]),
      .lu_slot_i(res_slot),
      .lu_kind_i(stb_lu_kind_i),
      .lu_data_i(stb_lu_data_i),
      .lu_hits_i(stb_lu_hits_i),
      .r_valid_i(port_r_valid[LKS_AXI_ID_DATA]),
      .r_done_i(port_r_done[LKS_AXI_ID_DATA]),
      .r_slot_i(r_slot),
      .r_data_i(m_axi_rdata_i),
      .r_err_i(r_err),
      .r_parity_i(r_parity),
      .req_parity_err_o(port_req_parity_err[LKS_AXI_ID_DATA]),
      .rsp_parity_err_o(port_rsp_parity_err[LKS_AXI_ID_DATA])
  );

  // AR ARBITRATION
  wire [AR_W-1:0] ar_q;
  wire ar_valid = ar_q[AR_W-1];
  wire ar_free = !ar_valid || m_axi_arready_i;

  wire [FLIGHT*SLOT_W-1:0] flight_slots[0:PORTS-1];
  wire [FLIGHT-1:0] flight_drop[0:PORTS-1];
  wire [FLIGHT_W-1:0] flight_rd[0:PORTS-1];
  wire [FLIGHT_W-1:0] flight_wr[0:PORTS-1];
  wire [FLIGHT_CNT_W-1:0] flight_cnt[0:PORTS-1];

  genvar id;
  generate
    for (id = 0; id < PORTS; id = id + 1) begin : g_flight
      assign flight_slots[id] = track[id*FL_W+:FLIGHT*SLOT_W];
      assign flight_drop[id] = track[id*FL_W+FL_DROP+:FLIGHT];
      assign flight_rd[id] = track[id*FL_W+FL_RD+:FLIGHT_W];
      assign flight_wr[id] = track[id*FL_W+FL_WR+:FLIGHT_W];
      assign flight_cnt[id] = track[id*FL_W+FL_CNT+:FLIGHT_CNT_W];
    end
  endgenerate

  wire [PORTS-1:0] port_eligible;
  assign port_eligible[0] = port_cand_valid[0] && flight_cnt[0] < FLIGHT_TOP;
  assign port_eligible[1] = port_cand_valid[1] && flight_cnt[1] < FLIGHT_TOP;
  wire take_data = port_eligible[1] && (!port_eligible[0] || !last_port);
  wire ar_load = ar_free && (port_eligible != {PORTS{1'b0}});
  wire load_port = take_data;

  assign port_grant[0] = ar_load && !take_data;
  assign port_grant[1] = ar_load && take_data;

  wire [LKS_AXI_ID_W-1:0] load_id = load_port;
  wire [AR_W-1:0] ar_d = ar_load ?
      {1'b1, load_id, port_cand_io[load_port], port_cand_parity[load_port], port_cand_be[load_port],
       port_cand_waddr[load_port]} :
      {ar_valid && !m_axi_arready_i, ar_q[AR_W-2:0]};
  // Read by the checker, which reports copies that disagree outside upset tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ar_differ;
  wire aw_differ;
  wire w_differ;
  wire track_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  rgv_lks_tmr #(
      .W(AR_W)
  ) u_ar (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(ar_d),
      .q_o(ar_q),
      .differ_o(ar_differ)
  );

  wire [LKS_AXI_ID_W-1:0] ar_id = ar_q[AR_W-2-:LKS_AXI_ID_W];
  wire ar_io = ar_q[LKS_BE_W+LKS_WADDR_W+1];
  wire ar_parity = ar_q[LKS_BE_W+LKS_WADDR_W];
  wire [LKS_BE_W-1:0] ar_be = ar_q[LKS_WADDR_W+:LKS_BE_W];
  wire [LKS_WADDR_W-1:0] ar_waddr = ar_q[LKS_WADDR_W-1:0];

  // An I/O load reads only its own bytes, from the lowest one, because a
  // device register may change on a read of its neighbours.
  reg [1:0] ar_byte;
  reg [2:0] ar_size;
  always @* begin
    ar_byte = 2'd0;
    ar_size = LKS_AXI_SIZE_WORD;
    if (ar_io) begin
      if (ar_be[0]) ar_byte = 2'd0;
      else if (ar_be[1]) ar_byte = 2'd1;
      else if (ar_be[2]) ar_byte = 2'd2;
      else ar_byte = 2'd3;
      if (ar_be == 4'b0011 || ar_be == 4'b1100) ar_size = SIZE_HALF;
      else if (ar_be != 4'b1111) ar_size = SIZE_BYTE;
    end
  end

  assign m_axi_arvalid_o = ar_valid;
  assign m_axi_arid_o = ar_id;
  assign m_axi_araddr_o = {ar_waddr, ar_byte};
  assign m_axi_arlen_o = 8'd0;
  assign m_axi_arsize_o = ar_size;
  assign m_axi_arburst_o = LKS_AXI_BURST_INCR;
  assign m_axi_arprot_o = ar_id == LKS_AXI_ID_FETCH[LKS_AXI_ID_W-1:0] ? LKS_AXI_PROT_FETCH : LKS_AXI_PROT_DATA;

  // LOOKUP BESIDE THE READ
  // The lookup runs in the first cycle on AR, from the voted payload, and
  // its result comes back registered in the next cycle.
  assign lu_valid_o = lu_valid && !rec_stop_i;
  assign lu_waddr_o = ar_waddr;
  assign lu_be_o = ar_be;
  assign lu_older_o = lu_older & stb_busy_i;
  assign io_open_o = io_first;

  wire res_now = res_valid && stb_lu_valid_i && !rec_stop_i;
  wire res_drop = res_now && stb_lu_kind_i != LKS_LOOKUP_MISS;
  assign port_lu_valid[0] = res_now && !res_port;
  assign port_lu_valid[1] = res_now && res_port;

  // R DISPATCH
  // A beat whose read forwarded or overlapped partly is dropped, also when
  // the lookup result arrives in the same cycle as the beat.
  wire r_port = m_axi_rid_i;
  wire [FLIGHT_W-1:0] r_index = flight_rd[r_port];
  wire r_known = flight_cnt[r_port] != {FLIGHT_CNT_W{1'b0}};
  wire r_drop = flight_drop[r_port][r_index] || (res_drop && res_port == r_port && res_flight == r_index);
  wire r_deliver = r_fire && r_known && !r_drop && !rec_stop_i;

  assign r_slot = flight_slots[r_port][r_index*SLOT_W+:SLOT_W];
  assign port_r_valid[0] = r_deliver && !r_port;
  assign port_r_valid[1] = r_deliver && r_port;
  assign port_r_done[0] = r_fire && r_known && !r_port;
  assign port_r_done[1] = r_fire && r_known && r_port;

  // NEXT TRACKING STATE
  // One queue per ID in AR order: the slot a beat answers and whether the
  // beat is dropped. A queue entry lives from the AR load to the R beat.
  integer port;
  integer entry;
  integer base;
  always @* begin
    track_d = track;
    for (port = 0; port < PORTS; port = port + 1) begin
      base = port * FL_W;
      for (entry = 0; entry < FLIGHT; entry = entry + 1) begin
        if (rec_stop_i || (res_drop && res_port == port[0] && res_flight == entry[FLIGHT_W-1:0])) begin
          track_d[base+FL_DROP+entry] = 1'b1;
        end
        if (ar_load && load_port == port[0] && flight_wr[port] == entry[FLIGHT_W-1:0]) begin
          track_d[base+entry*SLOT_W+:SLOT_W] = port_cand_slot[port];
          track_d[base+FL_DROP+entry] = rec_stop_i;
        end
      end
      if (ar_load && load_port == port[0]) track_d[base+FL_WR+:FLIGHT_W] = flight_wr[port] + 1'b1;
      if (r_fire && r_known && r_port == port[0]) begin
        track_d[base+FL_RD+:FLIGHT_W] = flight_rd[port] + 1'b1;
      end
      track_d[base+FL_CNT+:FLIGHT_CNT_W] = flight_cnt[port] +
          {{FLIGHT_CNT_W - 1{1'b0}}, ar_load && load_port == port[0]} -
          {{FLIGHT_CNT_W - 1{1'b0}}, r_fire && r_known && r_port == port[0]};
    end

    track_d[AR_FIRST] = ar_load;
    track_d[IO_FIRST] = ar_load && port_cand_io[load_port];
    track_d[LU_VALID] = ar_load && !port_cand_io[load_port] && !rec_stop_i;
    if (ar_load) begin
      track_d[LU_PORT] = load_port;
      track_d[LU_SLOT+:SLOT_W] = port_cand_slot[load_port];
      track_d[LU_FLIGHT+:FLIGHT_W] = flight_wr[load_port];
      track_d[LU_OLDER+:LKS_STB_DEPTH] = port_cand_older[load_port];
      track_d[LAST_PORT] = load_port;
    end
    track_d[RES_VALID] = lu_valid && !rec_stop_i;
    track_d[RES_PORT] = lu_port;
    track_d[RES_SLOT+:SLOT_W] = lu_slot;
    track_d[RES_FLIGHT+:FLIGHT_W] = lu_flight;
  end

  rgv_lks_tmr #(
      .W(TRACK_W)
  ) u_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(track_d),
      .q_o(track),
      .differ_o(track_differ)
  );

  assign m_axi_rready_o = rst_ni;
  assign drained_o = flight_cnt[0] == {FLIGHT_CNT_W{1'b0}} && flight_cnt[1] == {FLIGHT_CNT_W{1'b0}};

  // WRITES
  wire [AW_W-1:0] aw_q;
  wire [W_W-1:0] w_q;
  wire aw_valid = aw_q[AW_W-1];
  wire w_valid = w_q[W_W-1];
  wire write_take = stb_wr_valid_i && !rec_fatal_i && (!aw_valid || m_axi_awready_i) &&
      (!w_valid || m_axi_wready_i);
  wire [AW_W-1:0] aw_d = write_take ? {1'b1, stb_wr_waddr_i} : {aw_valid && !m_axi_awready_i, aw_q[AW_W-2:0]};
  wire [W_W-1:0] w_d = write_take ? {1'b1, stb_wr_be_i, stb_wr_data_i} : {w_valid && !m_axi_wready_i, w_q[W_W-2:0]};

  rgv_lks_tmr #(
      .W(AW_W)
  ) u_aw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(aw_d),
      .q_o(aw_q),
      .differ_o(aw_differ)
  );

  rgv_lks_tmr #(
      .W(W_W)
  ) u_w (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(w_d),
      .q_o(w_q),
      .differ_o(w_differ)
  );

  assign wr_take_o = write_take;
  assign m_axi_awvalid_o = aw_valid;
  assign m_axi_awid_o = LKS_AXI_ID_WRITE[LKS_AXI_ID_W-1:0];
  assign m_axi_awaddr_o = {aw_q[LKS_WADDR_W-1:0], 2'b00};
  assign m_axi_awlen_o = 8'd0;
  assign m_axi_awsize_o = LKS_AXI_SIZE_WORD;
  assign m_axi_awburst_o = LKS_AXI_BURST_INCR;
  assign m_axi_awprot_o = LKS_AXI_PROT_DATA;
  assign m_axi_wvalid_o = w_valid;
  assign m_axi_wdata_o = w_q[LKS_XLEN-1:0];
  assign m_axi_wstrb_o = w_q[LKS_XLEN+:LKS_BE_W];
  assign m_axi_wlast_o = 1'b1;

  assign m_axi_bready_o = rst_ni;
  assign b_valid_o = m_axi_bvalid_i && m_axi_bready_o;
  assign b_resp_o = m_axi_bresp_i;

  // PATH PARITY
  // The request parity is checked on the voted AR payload in its first
  // cycle and registered. A response word is checked in the cycle it is
  // offered, so its rollback wins over anything the core does with it.
  wire ar_parity_err = ar_first && (^{ar_parity, ar_be, ar_waddr});
  reg  parity_err_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_err_q <= 1'b0;
    end else begin
      parity_err_q <= ar_parity_err || stb_parity_err_i || (port_req_parity_err != {PORTS{1'b0}});
    end
  end

  assign parity_err_o = parity_err_q || (port_rsp_parity_err != {PORTS{1'b0}});

endmodule
