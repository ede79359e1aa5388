// Load-store read channel: AR register, read tracking queue, response stage and load buffer.
`include "rgv_widths.vh"

module rgv_lsu_ld #(
    parameter integer SLOT_W  = 3,   // load buffer slot;
    parameter integer EGP_W   = 6,   // element group pointer, 0 to 32;
    parameter integer EL_W    = 10,  // element index, 0 to 512;
    parameter integer PEG_W   = 8,   // signed element group position;
    parameter integer JW_W    = 12,
    parameter integer BLOCK_W = 28,  // address of a 16-byte block
    parameter integer WDEPTH  = 8    // write tracking queue entries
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
    input wire take_bank_i,  // load buffer bank of the read's instruction
    output wire free_o,
    // control
    input wire flush_i,
    input wire keep_i,  // returned data goes into the load buffer
    input wire drain_i,  // answers are taken whether or not their data fits
    input wire [EGP_W-1:0] wfree_i,  // lowest element group not yet written back
    input wire bank_i,  // bank of the main context; the other bank is the younger load's
    input wire [EGP_W-1:0] young_floor_i,  // first element group of the younger load
    input wire young_drop_i,  // the younger load's reads are dropped
    output wire stale_o,  // answers of dropped reads are still due
    output wire young_err_o,  // an error answer of the younger load is held
    input wire [WDEPTH-1:0] block_valid_i,  // blocks with a write unanswered or unresolved
    input wire [WDEPTH*BLOCK_W-1:0] block_addr_i,
    // response stage
    output wire rsp_valid_o,
    output wire rsp_err_o,
    output wire [`RGV_XLEN-1:0] rsp_addr_o,
    output wire [JW_W-1:0] rsp_jw_o,
    output wire [EL_W-1:0] rsp_elem_o,
    output wire rsp_single_o,
    output wire rsp_kept_o,  // the data went into the load buffer
    // oldest transaction in flight
    output wire oldest_valid_o,
    output wire [PEG_W-1:0] oldest_eg_o,
    output wire empty_o,
    // load buffer read
    input wire [SLOT_W-1:0] buf_slot_i,
    input wire buf_bank_i,
    output wire [`RGV_EG_W-1:0] buf_data_o,
    // AXI4 read channels
    output wire [`RGV_AXI_ID_W-1:0] m_axi_arid,
    output wire [`RGV_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [`RGV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [`RGV_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RGV_AXI_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`RGV_AXI_ID_W-1:0] m_axi_rid,
    input wire [`RGV_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`RGV_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

  `include "rgv_defines.vh"

  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;
  localparam integer REC_W = 72;  // {single, bank, elem, lanes, jw, addr}
  localparam [CNT_W-1:0] MAX_OUT = 4'd8;
  localparam [1:0] BURST_INCR = 2'b01;

  // Single ID, single beat: the response ID and last flag carry nothing.
  wire unused_r = &{1'b0, m_axi_rid, m_axi_rlast, m_axi_rresp[0]};

  reg  running_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // AR REGISTER
  reg                 ar_valid_q;
  reg                 ar_stale_q;  // belongs to a flushed instruction
  reg     [      2:0] ar_size_q;
  reg     [REC_W-1:0] ar_rec_q;
  reg     [CNT_W-1:0] out_q;  // accepted and not yet answered
  reg                 ar_shown_q;  // offered and not yet accepted
  reg                 ar_bank_q;
  reg                 ar_drop_q;  // belongs to a dropped younger load

  // A read is held while its block has a write of an older store in the tracking queue. The
  // queue gains no entry while a load runs, so a read once offered stays offered, and a read
  // already offered for a flushed load is never held.
  reg                 ar_hit;
  integer             w;
  always @* begin
    ar_hit = 1'b0;
    for (w = 0; w < WDEPTH; w = w + 1) begin
      if (block_valid_i[w] && (block_addr_i[w*BLOCK_W+:BLOCK_W] == ar_rec_q[31:4])) ar_hit = 1'b1;
    end
  end

  assign m_axi_arvalid = ar_valid_q && (out_q < MAX_OUT) && (ar_shown_q || !ar_hit);
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  assign free_o = !ar_valid_q || ar_hs;
  assign m_axi_arid = 4'd0;
  assign m_axi_araddr = ar_rec_q[31:0];
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = ar_size_q;
  assign m_axi_arburst = BURST_INCR;

  // TRACKING QUEUE
  reg     [DEPTH*REC_W-1:0] queue_q;
  reg     [      PTR_W-1:0] wr_ptr_q;
  reg     [      PTR_W-1:0] rd_ptr_q;
  reg     [      CNT_W-1:0] count_q;
  reg     [      CNT_W-1:0] drop_q;  // answers still owed to flushed instructions
  reg     [      DEPTH-1:0] stale_q;  // entries of a dropped younger load

  // entries between the head and the tail
  reg     [      DEPTH-1:0] queued;
  reg     [      PTR_W-1:0] behind;
  integer                   q;
  always @* begin
    for (q = 0; q < DEPTH; q = q + 1) begin
      behind = q[PTR_W-1:0] - rd_ptr_q;
      queued[q] = {1'b0, behind} < count_q;
    end
  end

  wire [REC_W-1:0] head = queue_q[rd_ptr_q*REC_W+:REC_W];
  wire [JW_W-1:0] head_jw = head[32+:JW_W];
  // highest group the beat touches: one group when it starts on a group boundary
  wire [7:0] head_hi = head_jw[JW_W-1:4] + {7'd0, |head_jw[3:0]};
  wire [EGP_W-1:0] head_floor = (head[REC_W-2] == bank_i) ? wfree_i : young_floor_i;
  wire [8:0] head_room = {head_hi[7], head_hi} - {3'd0, head_floor};
  wire space_ok = $signed(head_room) < 9'sd8;

  // An error answer of the younger load waits in the response stage until the older load has
  // completed, and no answer is taken behind it.
  wire young_hold;
  wire head_bank = head[REC_W-2];
  wire head_stale = stale_q[rd_ptr_q];
  wire head_main = (head_bank == bank_i);
  wire head_ok = head_stale || (head_main ? (!keep_i || space_ok || drain_i) : space_ok);
  assign m_axi_rready = running_q && !young_hold && ((drop_q != 0) || ((count_q != 0) && head_ok));
  wire r_hs = m_axi_rvalid && m_axi_rready;
  wire drop_pop = r_hs && (drop_q != 0);
  wire pop = r_hs && (drop_q == 0);
  wire push = ar_hs && !ar_stale_q;
  wire ar_young = (ar_bank_q != bank_i);
  wire push_stale = ar_drop_q || (young_drop_i && ar_young);
  wire [CNT_W-1:0] count_next = count_q + {3'd0, push} - {3'd0, pop};
  wire ar_pending = m_axi_arvalid && !ar_hs && !ar_stale_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_stale_q <= 1'b0;
      ar_size_q <= 3'd0;
      ar_rec_q <= {REC_W{1'b0}};
      ar_shown_q <= 1'b0;
      ar_bank_q <= 1'b0;
      ar_drop_q <= 1'b0;
      out_q <= {CNT_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
      drop_q <= {CNT_W{1'b0}};
    end else begin
      out_q <= out_q + {3'd0, ar_hs} - {3'd0, r_hs};
      ar_shown_q <= m_axi_arvalid && !ar_hs;

      if (take_i) begin
        ar_valid_q <= 1'b1;
        ar_stale_q <= 1'b0;
        ar_drop_q  <= 1'b0;
        ar_size_q  <= size_i;
        ar_bank_q  <= take_bank_i;
        ar_rec_q   <= {single_i, take_bank_i, elem_i, lanes_i, jw_i, addr_i};
      end else if (ar_hs) begin
        ar_valid_q <= 1'b0;
        ar_stale_q <= 1'b0;
        ar_drop_q  <= 1'b0;
      end else if (young_drop_i && ar_valid_q && ar_young && !flush_i) begin
        // a dropped read that is already offered stays offered
        ar_valid_q <= m_axi_arvalid;
        ar_drop_q  <= 1'b1;
      end else if (flush_i && ar_valid_q) begin
        // A read held back by the outstanding limit or the block compare is not yet on the bus
        // and is dropped.
        ar_valid_q <= m_axi_arvalid;
        ar_stale_q <= m_axi_arvalid;
      end

      if (flush_i) begin
        wr_ptr_q <= {PTR_W{1'b0}};
        rd_ptr_q <= {PTR_W{1'b0}};
        count_q  <= {CNT_W{1'b0}};
        drop_q   <= drop_q - {3'd0, drop_pop} + count_next + {3'd0, ar_pending};
      end else begin
        if (push) wr_ptr_q <= wr_ptr_q + 3'd1;
        if (pop) rd_ptr_q <= rd_ptr_q + 3'd1;
        count_q <= count_next;
        drop_q  <= drop_q - {3'd0, drop_pop};
      end
    end
  end

  always @(posedge clk_i) begin
    if (push) queue_q[wr_ptr_q*REC_W+:REC_W] <= ar_rec_q;
  end

  // Reads of a dropped younger load are answered and discarded in order.
  integer e;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_q <= {DEPTH{1'b0}};
    else if (flush_i) stale_q <= {DEPTH{1'b0}};
    else begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (young_drop_i && queued[e] && (queue_q[e*REC_W+REC_W-2] != bank_i)) stale_q[e] <= 1'b1;
      end
      if (pop) stale_q[rd_ptr_q] <= 1'b0;
      if (push) stale_q[wr_ptr_q] <= push_stale;
    end
  end

  // RESPONSE STAGE
  reg              rsp_valid_q;
  reg              rsp_err_q;
  reg              rsp_fit_q;
  reg              rsp_stale_q;
  reg  [REC_W-1:0] rsp_rec_q;
  reg  [    127:0] rsp_data_q;

  wire             rsp_main = (rsp_rec_q[REC_W-2] == bank_i);
  assign young_hold = rsp_valid_q && rsp_err_q && !rsp_stale_q && !rsp_main;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_fit_q   <= 1'b0;
      rsp_stale_q <= 1'b0;
      rsp_rec_q   <= {REC_W{1'b0}};
    end else begin
      rsp_valid_q <= (pop || (young_hold && !young_drop_i)) && !flush_i;
      if (pop) begin
        rsp_err_q   <= m_axi_rresp[1];
        rsp_fit_q   <= space_ok;
        rsp_stale_q <= head_stale || (young_drop_i && !head_main);
        rsp_rec_q   <= head;
      end
    end
  end

  always @(posedge clk_i) begin
    if (pop) rsp_data_q <= m_axi_rdata;
  end

  wire [JW_W-1:0] rsp_jw = rsp_rec_q[32+:JW_W];
  wire [    15:0] rsp_lanes = rsp_rec_q[32+JW_W+:16];
  wire            rsp_live = rsp_valid_q && !rsp_stale_q;
  assign rsp_valid_o  = rsp_live && rsp_main;
  assign rsp_err_o    = rsp_err_q;
  assign rsp_addr_o   = rsp_rec_q[31:0];
  assign rsp_jw_o     = rsp_jw;
  assign rsp_elem_o   = rsp_rec_q[32+JW_W+16+:10];
  assign rsp_single_o = rsp_rec_q[REC_W-1];

  // OLDEST IN FLIGHT
  // Reads of the main context come before those of the younger load, so the main context
  // has none left once the oldest belongs to the younger or was dropped.
  reg [JW_W-1:0] oldest_jw;
  reg            oldest_any;
  reg            oldest_main;
  always @* begin
    if (rsp_valid_q) begin
      oldest_jw   = rsp_jw;
      oldest_any  = 1'b1;
      oldest_main = rsp_main && !rsp_stale_q;
    end else if (count_q != 0) begin
      oldest_jw   = head_jw;
      oldest_any  = 1'b1;
      oldest_main = head_main && !head_stale;
    end else begin
      oldest_jw   = ar_rec_q[32+:JW_W];
      oldest_any  = ar_valid_q && !ar_stale_q;
      oldest_main = !ar_young && !ar_drop_q;
    end
  end
  assign oldest_valid_o = oldest_any && oldest_main;
  assign empty_o = !oldest_valid_o;
  assign oldest_eg_o = oldest_jw[JW_W-1:4];
  assign stale_o = (|stale_q) || (rsp_valid_q && rsp_stale_q) || (ar_valid_q && ar_drop_q);
  assign young_err_o = young_hold;

  // LOAD BUFFER
  // Lane l of a beat holds register byte jw + l, so the beat is rotated up by jw mod 16
  // bytes and split between element groups jw/16 and jw/16 + 1.
  wire [  3:0] rot = rsp_jw[3:0];
  wire [  7:0] rot_bits = {4'd0, 4'd0 - rot} << 3;
  wire [255:0] rsp_pair = {rsp_data_q, rsp_data_q};
  wire [255:0] rsp_pair_sh = rsp_pair >> ((rot == 4'd0) ? 8'd128 : rot_bits);
  wire [127:0] rot_data = rsp_pair_sh[127:0];
  wire [ 31:0] lane_pair = {rsp_lanes, rsp_lanes};
  wire [ 31:0] lane_pair_sh = lane_pair >> ((rot == 4'd0) ? 5'd16 : {1'b0, 4'd0 - rot});
  wire [ 15:0] rot_lanes = lane_pair_sh[15:0];
  wire [  2:0] slot_lo = rsp_jw[6:4];
  wire [  2:0] slot_hi = slot_lo + 3'd1;
  // the main context keeps its answers only while it runs, the younger load always
  wire         fill_main = rsp_live && rsp_main && !rsp_err_q && keep_i && rsp_fit_q;
  wire         fill_young = rsp_live && !rsp_main && !rsp_err_q && rsp_fit_q;
  wire         fill = fill_main || fill_young;
  wire         fill_bank = rsp_rec_q[REC_W-2];
  assign rsp_kept_o = fill_main;

  // one bank of 8 groups per context
  reg     [2*DEPTH*128-1:0] buf_q;
  integer                   s;
  integer                   b;
  always @(posedge clk_i) begin
    for (s = 0; s < 2 * DEPTH; s = s + 1) begin
      for (b = 0; b < 16; b = b + 1) begin
        if (fill && rot_lanes[b] && (s[3] == fill_bank) &&
            (((s[2:0] == slot_lo) && (b[3:0] >= rot)) || ((s[2:0] == slot_hi) && (b[3:0] < rot))))
          buf_q[s*128+b*8+:8] <= rot_data[b*8+:8];
      end
    end
  end

  assign buf_data_o = buf_q[{buf_bank_i, buf_slot_i}*128+:128];

  wire unused_bits = &{1'b0, oldest_jw[3:0], rsp_pair_sh[255:128], lane_pair_sh[31:16]};

endmodule
