// Load-store write channel: store buffer, AW and W registers and write tracking queue.
`include "rgv_widths.vh"

module rgv_lsu_st #(
    parameter integer SLOT_W  = 3,   // store buffer slot;
    parameter integer EL_W    = 10,  // element index, 0 to 512;
    parameter integer DEPTH   = 8,
    parameter integer CNT_W   = 4,
    parameter integer JW_W    = 12,
    parameter integer BLOCK_W = 28   // address of a 16-byte block
) (
    input wire clk_i,
    input wire rst_ni,
    // transaction from the address generator
    input wire take_i,
    input wire [`RGV_XLEN-1:0] addr_i,
    input wire [`RGV_AXI_SIZE_W-1:0] size_i,
    input wire [JW_W-1:0] jw_i,
    input wire [`RGV_EG_BYTES-1:0] lanes_i,
    input wire [EL_W-1:0] elem_i,
    input wire single_i,
    output wire free_o,
    // control
    input wire flush_i,
    input wire cancel_i,  // withdraw a write that is not yet on the bus (flush does too)
    input wire retry_i,  // the transaction retries part of the failed beat
    input wire fault_keep_i,  // the answer in the response stage is the failed beat
    // store buffer fill
    input wire fill_i,
    input wire [SLOT_W-1:0] fill_slot_i,
    input wire [`RGV_EG_W-1:0] fill_data_i,
    // write response
    output wire rsp_valid_o,
    output wire rsp_err_o,
    output wire [`RGV_XLEN-1:0] rsp_addr_o,
    output wire [JW_W-1:0] rsp_jw_o,
    output wire [EL_W-1:0] rsp_elem_o,
    output wire rsp_single_o,
    output wire err_now_o,  // an error answer of this instruction arrives this cycle
    // oldest unacknowledged write
    output wire head_valid_o,
    output wire [EL_W-1:0] head_elem_o,
    output wire empty_o,
    output wire owed_o,
    // write tail
    input wire tail_keep_i,  // a write answered with an error is pushed back as it pops
    input wire tail_hold_i,  // answers belong to retries and pop nothing
    input wire tail_drop_i,  // the entry at the head is resolved
    input wire tail_clear_i,
    input wire tail_take_i,  // a retry or resend of the entry at the head, never pushed
    input wire [`RGV_XLEN-1:0] tail_addr_i,
    input wire [`RGV_AXI_SIZE_W-1:0] tail_size_i,
    input wire [`RGV_EG_BYTES-1:0] tail_lanes_i,
    output wire idle_o,  // every write taken has been accepted on AW and W
    output wire room_o,  // a write taken now is offered in the next cycle
    output wire [CNT_W-1:0] count_o,
    output wire pop_o,
    output wire retry_answer_o,
    output wire answer_err_o,
    // entry at the head of the tracking queue
    output wire [`RGV_XLEN-1:0] front_addr_o,
    output wire [JW_W-1:0] front_jw_o,
    output wire [EL_W-1:0] front_elem_o,
    output wire front_single_o,
    output wire [`RGV_EG_BYTES-1:0] front_strb_o,
    // 16-byte blocks of the valid entries, for the read hold
    output wire [DEPTH-1:0] block_valid_o,
    output wire [DEPTH*BLOCK_W-1:0] block_addr_o,
    // AXI4 write channels
    output wire [`RGV_AXI_ID_W-1:0] m_axi_awid,
    output wire [`RGV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [`RGV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [`RGV_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RGV_AXI_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`RGV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`RGV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`RGV_AXI_ID_W-1:0] m_axi_bid,
    input wire [`RGV_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready
);

  `include "rgv_defines.vh"

  localparam integer PTR_W = 3;
  localparam integer REC_W = 55;  // {single, elem, jw, addr}
  localparam [CNT_W-1:0] MAX_OUT = 4'd8;
  localparam [1:0] BURST_INCR = 2'b01;

  wire unused_b = &{1'b0, m_axi_bid, m_axi_bresp[0]};

  reg  running_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // STORE BUFFER
  reg [DEPTH*128-1:0] buf_q;
  always @(posedge clk_i) begin
    if (fill_i) buf_q[fill_slot_i*128+:128] <= fill_data_i;
  end

  // Lane l carries register byte jw + l: pick each byte from element group jw/16 or the
  // one above it, then rotate down by jw mod 16.
  wire    [  3:0] rot = jw_i[3:0];
  wire    [  2:0] slot_lo = jw_i[6:4];
  wire    [  2:0] slot_hi = slot_lo + 3'd1;
  wire    [127:0] eg_lo = buf_q[slot_lo*128+:128];
  wire    [127:0] eg_hi = buf_q[slot_hi*128+:128];
  reg     [127:0] composed;
  integer         b;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      composed[b*8+:8] = (b[3:0] >= rot) ? eg_lo[b*8+:8] : eg_hi[b*8+:8];
    end
  end
  wire    [255:0] comp_pair = {composed, composed};
  wire    [255:0] comp_sh = comp_pair >> {rot, 3'b000};
  wire    [ 15:0] take_lanes = tail_take_i ? tail_lanes_i : lanes_i;
  reg     [127:0] lane_bits;
  integer         k;
  always @* begin
    for (k = 0; k < 16; k = k + 1) lane_bits[k*8+:8] = {8{take_lanes[k]}};
  end
  wire [127:0] lane_data = comp_sh[127:0] & lane_bits;

  // A retry takes its bytes from the failed beat as it was sent, so it needs no register
  // file read while grants may be stopped for a pending register-file error.
  // The tail takes its bytes from the kept entry for the same reason.
  reg  [127:0] fault_data_q;
  wire [127:0] front_data;
  reg  [127:0] take_data;
  always @* begin
    if (tail_take_i) take_data = front_data & lane_bits;
    else if (retry_i) take_data = fault_data_q & lane_bits;
    else take_data = lane_data;
  end
  wire             unused_comp = &{1'b0, comp_sh[255:128]};

  // AW AND W REGISTERS
  reg              aw_valid_q;
  reg              aw_stale_q;
  reg              aw_sent_q;  // the AW of the pending W has been accepted
  reg              aw_tail_q;  // a retry or resend of the tail, not tracked
  reg  [      2:0] aw_size_q;
  reg  [REC_W-1:0] aw_rec_q;
  reg              w_valid_q;
  reg  [    127:0] w_data_q;
  reg  [     15:0] w_strb_q;
  reg  [CNT_W-1:0] out_q;

  // W is shown only with or after its AW, so a write held back by the outstanding
  // limit has nothing on the bus yet and can still be withdrawn.
  assign m_axi_awvalid = aw_valid_q && (out_q < MAX_OUT);
  assign m_axi_wvalid  = w_valid_q && (aw_sent_q || m_axi_awvalid);
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire aw_done = !aw_valid_q || aw_hs;
  wire w_done = !w_valid_q || w_hs;
  assign free_o = aw_done && w_done;
  wire withdraw = (cancel_i || flush_i) && aw_valid_q && !m_axi_awvalid;

  assign m_axi_awid = 4'd0;
  assign m_axi_awaddr = aw_rec_q[31:0];
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = aw_size_q;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = w_strb_q;
  assign m_axi_wlast = 1'b1;

  // TRACKING QUEUE
  reg  [DEPTH*REC_W-1:0] queue_q;
  reg  [  DEPTH*128-1:0] queue_data_q;  // data of each write, as sent
  reg  [   DEPTH*16-1:0] queue_strb_q;
  reg  [      DEPTH-1:0] slot_valid_q;
  reg  [      PTR_W-1:0] wr_ptr_q;
  reg  [      PTR_W-1:0] rd_ptr_q;
  reg  [      CNT_W-1:0] count_q;
  reg  [      CNT_W-1:0] owed_q;  // responses owed to flushed instructions

  wire [      REC_W-1:0] head = queue_q[rd_ptr_q*REC_W+:REC_W];
  assign m_axi_bready = running_q;
  wire b_hs = m_axi_bvalid && m_axi_bready;
  wire owed_pop = b_hs && (owed_q != 0);
  wire pop = b_hs && (owed_q == 0) && !tail_hold_i;
  wire retry_answer = b_hs && (owed_q == 0) && tail_hold_i;
  wire [CNT_W-1:0] out_next = out_q + {3'd0, aw_hs} - {3'd0, b_hs};
  wire push = aw_hs && !aw_stale_q && !aw_tail_q;
  wire push_back = pop && tail_keep_i && m_axi_bresp[1];
  wire put = push || push_back;
  wire take_out = pop || tail_drop_i;
  wire [CNT_W-1:0] count_next = count_q + {3'd0, put} - {3'd0, take_out};
  assign err_now_o = pop && m_axi_bresp[1];
  wire aw_pending = m_axi_awvalid && !aw_hs && !aw_stale_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_stale_q <= 1'b0;
      aw_sent_q <= 1'b0;
      aw_tail_q <= 1'b0;
      aw_size_q <= 3'd0;
      aw_rec_q <= {REC_W{1'b0}};
      w_valid_q <= 1'b0;
      w_strb_q <= 16'd0;
      out_q <= {CNT_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
      owed_q <= {CNT_W{1'b0}};
      slot_valid_q <= {DEPTH{1'b0}};
    end else begin
      out_q <= out_next;

      if (take_i || tail_take_i) begin
        aw_valid_q <= 1'b1;
        aw_stale_q <= 1'b0;
        aw_sent_q  <= 1'b0;
        aw_tail_q  <= tail_take_i;
        aw_size_q  <= tail_take_i ? tail_size_i : size_i;
        aw_rec_q   <= {single_i, elem_i, jw_i, tail_take_i ? tail_addr_i : addr_i};
        w_valid_q  <= 1'b1;
        w_strb_q   <= take_lanes;
      end else if (withdraw) begin
        aw_valid_q <= 1'b0;
        w_valid_q  <= 1'b0;
      end else begin
        if (aw_hs) begin
          aw_valid_q <= 1'b0;
          aw_stale_q <= 1'b0;
          aw_sent_q  <= 1'b1;
        end else if (flush_i && aw_valid_q) begin
          aw_stale_q <= 1'b1;
        end
        if (w_hs) begin
          w_valid_q <= 1'b0;
          aw_sent_q <= 1'b0;
        end
      end

      // a flush turns every write still to be answered into an owed response
      owed_q <= owed_q - {3'd0, owed_pop} +
          (flush_i ? (count_next + {3'd0, aw_pending}) : {CNT_W{1'b0}});

      if (flush_i || tail_clear_i) begin
        wr_ptr_q <= {PTR_W{1'b0}};
        rd_ptr_q <= {PTR_W{1'b0}};
        count_q <= {CNT_W{1'b0}};
        slot_valid_q <= {DEPTH{1'b0}};
      end else begin
        if (put) wr_ptr_q <= wr_ptr_q + 3'd1;
        if (take_out) rd_ptr_q <= rd_ptr_q + 3'd1;
        count_q <= count_next;
        // A full queue pushes a failed entry back into the slot it pops from.
        if (take_out) slot_valid_q[rd_ptr_q] <= 1'b0;
        if (put) slot_valid_q[wr_ptr_q] <= 1'b1;
      end
    end
  end

  assign front_data = queue_data_q[rd_ptr_q*128+:128];
  wire [15:0] front_strb = queue_strb_q[rd_ptr_q*16+:16];

  always @(posedge clk_i) begin
    if (take_i || tail_take_i) w_data_q <= take_data;
    if (push) begin
      queue_q[wr_ptr_q*REC_W+:REC_W]  <= aw_rec_q;
      queue_data_q[wr_ptr_q*128+:128] <= w_data_q;
      queue_strb_q[wr_ptr_q*16+:16]   <= w_strb_q;
    end else if (push_back) begin
      queue_q[wr_ptr_q*REC_W+:REC_W]  <= head;
      queue_data_q[wr_ptr_q*128+:128] <= front_data;
      queue_strb_q[wr_ptr_q*16+:16]   <= front_strb;
    end
  end

  // RESPONSE
  reg             rsp_valid_q;
  reg             rsp_err_q;
  reg [REC_W-1:0] rsp_rec_q;
  reg [    127:0] rsp_data_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rec_q   <= {REC_W{1'b0}};
    end else begin
      rsp_valid_q <= pop && !flush_i;
      if (pop) begin
        rsp_err_q <= m_axi_bresp[1];
        rsp_rec_q <= head;
      end
    end
  end

  always @(posedge clk_i) begin
    if (pop) rsp_data_q <= front_data;
    if (fault_keep_i) fault_data_q <= rsp_data_q;
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_err_o = rsp_err_q;
  assign rsp_addr_o = rsp_rec_q[31:0];
  assign rsp_jw_o = rsp_rec_q[32+:JW_W];
  assign rsp_elem_o = rsp_rec_q[32+JW_W+:10];
  assign rsp_single_o = rsp_rec_q[REC_W-1];

  // OLDEST UNACKNOWLEDGED
  wire aw_current = aw_valid_q && !aw_stale_q;
  assign head_valid_o = rsp_valid_q || (count_q != 0) || aw_current;
  assign head_elem_o = rsp_valid_q ? rsp_rec_q[32+JW_W+:10] :
                       (count_q != 0) ? head[32+JW_W+:10] : aw_rec_q[32+JW_W+:10];
  assign empty_o = !head_valid_o && !(w_valid_q && !aw_stale_q);
  assign owed_o = (owed_q != 0) || (aw_valid_q && aw_stale_q);

  // WRITE TAIL
  assign idle_o = !aw_valid_q && !w_valid_q;
  assign room_o = out_next < MAX_OUT;
  assign count_o = count_q;
  assign pop_o = pop;
  assign retry_answer_o = retry_answer;
  assign answer_err_o = m_axi_bresp[1];
  assign front_addr_o = head[31:0];
  assign front_jw_o = head[32+:JW_W];
  assign front_elem_o = head[32+JW_W+:10];
  assign front_single_o = head[REC_W-1];
  assign front_strb_o = front_strb;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_block
      assign block_addr_o[slot*BLOCK_W+:BLOCK_W] = queue_q[slot*REC_W+4+:BLOCK_W];
    end
  endgenerate
  assign block_valid_o = slot_valid_q;

endmodule
