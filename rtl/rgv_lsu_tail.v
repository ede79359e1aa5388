// Load-store write tail: collects a finished store's write responses and resolves its failed writes.
`include "rgv_widths.vh"

module rgv_lsu_tail #(
    parameter integer JW_W  = 12,  // signed register byte offset
    parameter integer EL_W  = 10,  // element index, 0 to 512
    parameter integer CNT_W = 4,
    parameter integer LANES = 16
) (
    input  wire                       clk_i,
    input  wire                       rst_ni,
    // hand-off from the main context
    input  wire                       start_i,
    input  wire [     `RGV_ROB_W-1:0] rob_i,
    input  wire [      `RGV_XLEN-1:0] base_i,
    input  wire [     `RGV_EEW_W-1:0] eew_i,
    input  wire                       unit_i,
    // write channel
    input  wire [          CNT_W-1:0] count_i,
    input  wire                       pop_i,
    input  wire                       answer_i,        // answer of a retry or resend
    input  wire                       answer_err_i,
    input  wire                       free_i,
    input  wire                       room_i,
    input  wire [      `RGV_XLEN-1:0] front_addr_i,
    input  wire [           JW_W-1:0] front_jw_i,
    input  wire [           EL_W-1:0] front_elem_i,
    input  wire                       front_single_i,
    input  wire [          LANES-1:0] front_strb_i,
    output wire                       keep_o,
    output wire                       hold_o,
    output wire                       drop_o,
    output wire                       clear_o,
    output wire                       take_o,
    output wire [      `RGV_XLEN-1:0] take_addr_o,
    output wire [`RGV_AXI_SIZE_W-1:0] take_size_o,
    output wire [          LANES-1:0] take_lanes_o,
    // status and completion
    output wire                       busy_o,
    output wire                       cpl_valid_o,
    output wire [     `RGV_ROB_W-1:0] cpl_rob_o,
    output wire [      `RGV_XLEN-1:0] cpl_data_o,
    output wire                       cpl_trap_o,
    output wire [   `RGV_CAUSE_W-1:0] cpl_cause_o,
    output wire [  `RGV_VSTART_W-1:0] cpl_vstart_o
);

  `include "rgv_defines.vh"

  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_COLLECT = 3'd1;  // every write on the bus is answered first
  localparam [2:0] T_PICK = 3'd2;  // next failed entry at the head of the queue
  localparam [2:0] T_RESEND = 3'd3;
  localparam [2:0] T_RETRY = 3'd4;
  localparam [2:0] T_DRAIN = 3'd5;  // a retry failed, the rest of them are collected
  localparam [2:0] T_CPL = 3'd6;

  localparam [RGV_AXI_SIZE_W-1:0] BEAT_SIZE = 3'd4;

  // Lanes of the element whose lowest lane is the single bit of low. An element at an
  // aligned base starts at a multiple of its width, so it covers the lanes above low.
  function automatic [LANES-1:0] element_lanes;
    input [LANES-1:0] low;
    input bytes;
    input [1:0] eew;
    begin
      if (bytes || (eew == RGV_SEW_8)) element_lanes = low;
      else if (eew == RGV_SEW_16) element_lanes = low | (low << 1);
      else element_lanes = low | (low << 1) | (low << 2) | (low << 3);
    end
  endfunction

  function automatic [3:0] lane_index;
    input [LANES-1:0] onehot;
    integer l;
    begin
      lane_index = 4'd0;
      for (l = 0; l < LANES; l = l + 1) begin
        if (onehot[l]) lane_index = lane_index | l[3:0];
      end
    end
  endfunction

  reg [2:0] state_q;
  reg [RGV_ROB_W-1:0] rob_q;
  reg [31:0] base_q;
  reg [1:0] eew_q;
  reg unit_q;
  reg bytes_q;  // unaligned base: one retry per byte
  reg [CNT_W-1:0] left_q;  // entries not yet answered while collecting
  reg first_q;  // the next failed entry is the first one
  reg split_q;  // the resend of the head entry failed
  reg [LANES-1:0] send_q;  // lanes of the head entry still to retry
  reg [LANES-1:0] wait_q;  // lanes of the head entry not yet answered
  reg trap_q;
  reg [EL_W-1:0] elem_q;
  reg [9:0] offset_q;  // register byte of the faulting element's first byte
  reg [31:0] fault_addr_q;  // a failed strided or indexed element
  reg [31:0] tval_q;

  // RETRY LANES
  wire [LANES-1:0] send_low = send_q & (~send_q + 16'd1);
  wire [LANES-1:0] send_group = element_lanes(send_low, bytes_q, eew_q) & send_q;
  wire [3:0] send_lane = lane_index(send_low);
  wire [LANES-1:0] wait_low = wait_q & (~wait_q + 16'd1);
  wire [LANES-1:0] wait_group = element_lanes(wait_low, bytes_q, eew_q) & wait_q;
  wire [LANES-1:0] wait_rest = wait_q & ~wait_group;
  wire [JW_W-1:0] wait_j = front_jw_i + {8'd0, lane_index(wait_low)};
  wire [JW_W-1:0] wait_elem = wait_j >> eew_q;
  wire [JW_W-1:0] wait_first = wait_elem << eew_q;
  wire [JW_W-1:0] front_first = {{(JW_W - EL_W) {1'b0}}, front_elem_i} << eew_q;

  wire [1:0] elow = {eew_i[1], eew_i[1] | eew_i[0]};  // element bytes minus one
  // The element's offset is registered with its index, so the address is one adder.
  wire [31:0] elem_addr = base_q + {22'd0, offset_q};

  // CONTROL
  wire in_collect = (state_q == T_COLLECT);
  wire in_pick = (state_q == T_PICK);
  wire in_resend = (state_q == T_RESEND);
  wire in_retry = (state_q == T_RETRY);
  wire in_drain = (state_q == T_DRAIN);

  wire [CNT_W-1:0] left_next = left_q - {3'd0, pop_i};
  wire [CNT_W-1:0] count_next = count_i - {3'd0, pop_i && !answer_err_i};
  wire answer_ok = answer_i && !answer_err_i;
  wire answer_bad = answer_i && answer_err_i;
  wire resend_go = in_pick && (count_i != 0) && !front_single_i && !first_q && !split_q &&
                   free_i && room_i;
  // Nothing is sent in the cycle of a failed answer or after it.
  wire retry_go = in_retry && (send_q != 0) && free_i && room_i && !answer_bad;
  wire resolved = (in_resend && answer_ok) || (in_retry && answer_ok && (wait_rest == 0));
  wire drained = in_drain && (wait_q == send_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= T_IDLE;
      rob_q <= {RGV_ROB_W{1'b0}};
      base_q <= 32'd0;
      eew_q <= RGV_SEW_8;
      unit_q <= 1'b0;
      bytes_q <= 1'b0;
      left_q <= {CNT_W{1'b0}};
      first_q <= 1'b0;
      split_q <= 1'b0;
      send_q <= {LANES{1'b0}};
      wait_q <= {LANES{1'b0}};
      trap_q <= 1'b0;
      elem_q <= {EL_W{1'b0}};
      offset_q <= 10'd0;
      fault_addr_q <= 32'd0;
      tval_q <= 32'd0;
    end else begin
      case (state_q)
        T_IDLE: begin
          if (start_i) begin
            state_q <= T_COLLECT;
            rob_q   <= rob_i;
            base_q  <= base_i;
            eew_q   <= eew_i;
            unit_q  <= unit_i;
            bytes_q <= |(base_i[1:0] & elow);
            left_q  <= count_i - {3'd0, pop_i};
            first_q <= 1'b1;
            split_q <= 1'b0;
            trap_q  <= 1'b0;
          end
        end
        T_COLLECT: begin
          left_q <= left_next;
          if (left_next == 0) state_q <= (count_next == 0) ? T_CPL : T_PICK;
        end
        T_PICK: begin
          if (count_i == 0) begin
            state_q <= T_CPL;
          end else if (front_single_i) begin
            state_q <= T_DRAIN;
            trap_q <= 1'b1;
            elem_q <= front_elem_i;
            offset_q <= front_first[9:0];
            fault_addr_q <= front_addr_i;
            send_q <= {LANES{1'b0}};
            wait_q <= {LANES{1'b0}};
          end else if (first_q || split_q) begin
            state_q <= T_RETRY;
            first_q <= 1'b0;
            split_q <= 1'b0;
            send_q  <= front_strb_i;
            wait_q  <= front_strb_i;
          end else if (resend_go) begin
            state_q <= T_RESEND;
          end
        end
        T_RESEND: begin
          if (answer_i) begin
            state_q <= T_PICK;
            split_q <= answer_err_i;
          end
        end
        T_RETRY: begin
          if (retry_go) send_q <= send_q & ~send_group;
          if (answer_i) wait_q <= wait_rest;
          if (answer_bad) begin
            state_q  <= T_DRAIN;
            trap_q   <= 1'b1;
            elem_q   <= wait_elem[EL_W-1:0];
            offset_q <= wait_first[9:0];
          end else if (resolved) begin
            state_q <= T_PICK;
          end
        end
        T_DRAIN: begin
          if (answer_i) wait_q <= wait_rest;
          if (drained) begin
            state_q <= T_CPL;
            tval_q  <= unit_q ? elem_addr : fault_addr_q;
          end
        end
        T_CPL:   state_q <= T_IDLE;
        default: state_q <= T_IDLE;
      endcase
    end
  end

  // Byte offsets stay below 512, so the top bits of the element index are never needed.
  wire unused_bits = &{1'b0, wait_j[JW_W-1:10], wait_elem[JW_W-1:EL_W], wait_first[JW_W-1:10], front_first[JW_W-1:10], elem_q[EL_W-1]};

  // OUTPUTS
  assign keep_o = in_collect;
  assign hold_o = !in_collect && (state_q != T_IDLE);
  assign drop_o = resolved;
  assign clear_o = drained;
  assign take_o = resend_go || retry_go;
  assign take_addr_o = in_pick ? front_addr_i : {front_addr_i[31:4], send_lane};
  assign take_size_o = in_pick ? BEAT_SIZE : bytes_q ? 3'd0 : {1'b0, eew_q};
  assign take_lanes_o = in_pick ? front_strb_i : send_group;
  assign busy_o = (state_q != T_IDLE);
  assign cpl_valid_o = (state_q == T_CPL);
  assign cpl_rob_o = rob_q;
  assign cpl_trap_o = trap_q;
  assign cpl_data_o = trap_q ? tval_q : 32'd0;
  assign cpl_cause_o = trap_q ? RGV_CAUSE_STORE_ACCESS : 5'd0;
  assign cpl_vstart_o = trap_q ? elem_q[8:0] : 9'd0;

endmodule
