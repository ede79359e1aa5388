// One core port of the AXI manager: request slots in order, the AR candidate and the ordered response.
`include "rgv_lks_widths.vh"

module rgv_lks_axi_port (
    input wire clk_i,
    input wire rst_ni,

    // core port
    input  wire                 req_valid_i,
    output wire                 req_ready_o,
    // Addresses are word aligned by the core contract.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LKS_XLEN-1:0] req_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 req_we_i,
    input  wire [`LKS_BE_W-1:0] req_be_i,
    input  wire [`LKS_XLEN-1:0] req_wdata_i,
    output wire                 rsp_valid_o,
    output wire [`LKS_XLEN-1:0] rsp_data_o,
    output wire                 rsp_err_o,

    // compare event of this port, recovery and configuration
    input wire                    ev_i,
    input wire                    rec_src_any_i,
    input wire                    rec_run_i,
    input wire                    rec_stop_i,
    input wire                    rec_fatal_i,
    input wire                    io_en_i,
    input wire [`LKS_WADDR_W-1:0] io_base_i,
    input wire [`LKS_WADDR_W-1:0] io_mask_i,

    // store buffer
    input  wire                      stb_full_i,
    input  wire [`LKS_STB_DEPTH-1:0] stb_busy_i,
    output wire                      st_valid_o,
    output wire [  `LKS_WADDR_W-1:0] st_waddr_o,
    output wire [     `LKS_BE_W-1:0] st_be_o,
    output wire [     `LKS_XLEN-1:0] st_data_o,
    output wire                      st_parity_o,

    // oldest read waiting for AR
    output wire                      cand_valid_o,
    output wire                      cand_io_o,
    output wire [   `LKS_SLOT_W-1:0] cand_slot_o,
    output wire [  `LKS_WADDR_W-1:0] cand_waddr_o,
    output wire [     `LKS_BE_W-1:0] cand_be_o,
    output wire                      cand_parity_o,
    output wire [`LKS_STB_DEPTH-1:0] cand_older_o,
    input  wire                      grant_i,

    // lookup result and R beat of one of this port's slots
    input wire lu_valid_i,
    input wire [`LKS_SLOT_W-1:0] lu_slot_i,
    input wire [`LKS_LOOKUP_W-1:0] lu_kind_i,
    input wire [`LKS_XLEN-1:0] lu_data_i,
    input wire [`LKS_STB_DEPTH-1:0] lu_hits_i,
    input wire r_valid_i,  // the beat answers the slot
    input wire r_done_i,  // a beat of the slot arrived, answered or dropped
    input wire [`LKS_SLOT_W-1:0] r_slot_i,
    input wire [`LKS_XLEN-1:0] r_data_i,
    input wire r_err_i,
    input wire r_parity_i,  // even parity over data and error
    output wire req_parity_err_o,  // an I/O read's stored request
    output wire rsp_parity_err_o  // the offered response word
);

  `include "rgv_lks_defs.vh"

  localparam integer SLOTS = LKS_PORT_OUTSTANDING;
  localparam integer SLOT_W = LKS_SLOT_W;
  localparam integer SLOT_CNT_W = 3;

  // SLOT STATES
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_WAIT = 3'd1;  // waiting for AR
  localparam [2:0] SLOT_ISSUED = 3'd2;  // on AR or in flight
  localparam [2:0] SLOT_HOLD = 3'd3;  // partial overlap, waiting for the entries to go
  localparam [2:0] SLOT_READY = 3'd4;  // response held
  localparam integer SLOT_STATE_W = 3;

  // VOTED STATE LAYOUT
  // Slot S in bits 25S+24:25S: {read in flight, hold mask, older mask,
  // events owed, I/O, state}, then the head as a one-hot mask, the tail and
  // the owed count.
  localparam integer IO_LSB = SLOT_STATE_W;
  localparam integer OWE_LSB = IO_LSB + 1;
  localparam integer OLDER_LSB = OWE_LSB + LKS_OUT_CNT_W;
  localparam integer HOLD_LSB = OLDER_LSB + LKS_STB_DEPTH;
  localparam integer FLIGHT_LSB = HOLD_LSB + LKS_STB_DEPTH;
  localparam integer SLOT_CTL_W = FLIGHT_LSB + 1;
  localparam integer HEAD_LSB = SLOTS * SLOT_CTL_W;
  localparam integer TAIL_LSB = HEAD_LSB + SLOTS;
  localparam integer OWED_LSB = TAIL_LSB + SLOT_W;
  localparam integer CONTROL_W = OWED_LSB + LKS_OUT_CNT_W;
  localparam [CONTROL_W-1:0] CONTROL_RESET = {{CONTROL_W - 1{1'b0}}, 1'b1} << HEAD_LSB;

  // SLOT WORDS
  // {parity, byte enables, word address} and {parity, error, data}
  localparam integer REQ_W = 1 + LKS_BE_W + LKS_WADDR_W;
  localparam integer RSP_W = 2 + LKS_XLEN;

  // VOTED SLOT STATE
  wire [CONTROL_W-1:0] port_control;
  reg [CONTROL_W-1:0] port_control_d;
  // Read by the checker, which reports copies that disagree outside upset tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire port_control_differ;
  /* verilator lint_on UNUSEDSIGNAL */

  rgv_lks_tmr #(
      .W(CONTROL_W),
      .RESET(CONTROL_RESET)
  ) u_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .d_i(port_control_d),
      .q_o(port_control),
      .differ_o(port_control_differ)
  );

  wire [SLOT_STATE_W-1:0] slot_state[0:SLOTS-1];
  wire [SLOTS-1:0] slot_io;
  wire [LKS_OUT_CNT_W-1:0] slot_owe[0:SLOTS-1];  // events still owed before an I/O read
  wire [LKS_STB_DEPTH-1:0] slot_older[0:SLOTS-1];
  wire [LKS_STB_DEPTH-1:0] slot_hold[0:SLOTS-1];
  wire [SLOTS-1:0] slot_flight;  // its read is on AXI until the R beat
  // The head is kept one-hot, so the response select and its parity flag
  // need no decoder after the vote.
  wire [SLOTS-1:0] head_hot = port_control[HEAD_LSB+:SLOTS];
  wire [SLOT_W-1:0] head = {head_hot[3] || head_hot[2], head_hot[3] || head_hot[1]};
  wire [SLOT_W-1:0] tail = port_control[TAIL_LSB+:SLOT_W];
  wire [LKS_OUT_CNT_W-1:0] owed = port_control[OWED_LSB+:LKS_OUT_CNT_W];

  wire [REQ_W-1:0] slot_req[0:SLOTS-1];
  wire [RSP_W-1:0] slot_rsp[0:SLOTS-1];
  wire [SLOTS-1:0] slot_req_bad;  // request parity of the stored fields failed in the last cycle
  wire [SLOTS-1:0] slot_rsp_bad;

  // OCCUPANCY
  // A slot is in use from acceptance until its response has been offered and
  // its R beat has arrived.
  reg [SLOT_CNT_W-1:0] port_used;
  reg [SLOT_CNT_W-1:0] port_waiting;
  integer count_slot;
  always @* begin
    port_used = {SLOT_CNT_W{1'b0}};
    port_waiting = {SLOT_CNT_W{1'b0}};
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin
      if (slot_state[count_slot] != SLOT_FREE || slot_flight[count_slot]) port_used = port_used + 1'b1;
      if (slot_state[count_slot] == SLOT_WAIT || slot_state[count_slot] == SLOT_HOLD) begin
        port_waiting = port_waiting + 1'b1;
      end
    end
  end

  // The tail slot can still wait for the beat of a re-read that forwarded,
  // after a younger slot has been freed.
  wire tail_free = slot_state[tail] == SLOT_FREE && !slot_flight[tail];

  assign req_ready_o = rec_run_i && !rec_fatal_i && port_used < SLOTS[SLOT_CNT_W-1:0] &&
      port_waiting < LKS_PORT_WAITING[SLOT_CNT_W-1:0] && !stb_full_i && tail_free;

  // ACCEPTANCE
  wire accept = req_valid_i && req_ready_o;
  wire [LKS_WADDR_W-1:0] req_waddr = req_addr_i[LKS_XLEN-1:2];
  wire req_io = io_en_i && ((req_waddr ^ io_base_i) & io_mask_i) == {LKS_WADDR_W{1'b0}};
  wire req_parity = ^{req_waddr, req_be_i};
  wire ev_now = ev_i && !rec_src_any_i && !rec_stop_i;

  assign st_valid_o = accept && req_we_i;
  assign st_waddr_o = req_waddr;
  assign st_be_o = req_be_i;
  assign st_data_o = req_wdata_i;
  assign st_parity_o = ^{req_be_i, req_waddr, req_wdata_i};

  // AR CANDIDATE
  // The oldest slot not yet on AR goes first, so an I/O read or a partial
  // overlap holds every younger read of the port.
  reg [SLOT_W-1:0] first_slot;
  reg first_found;
  integer scan;
  always @* begin
    first_slot  = head;
    first_found = 1'b0;
    for (scan = SLOTS - 1; scan >= 0; scan = scan - 1) begin
      if (slot_state[head+scan[SLOT_W-1:0]] == SLOT_WAIT ||
          slot_state[head+scan[SLOT_W-1:0]] == SLOT_HOLD) begin
        first_slot  = head + scan[SLOT_W-1:0];
        first_found = 1'b1;
      end
    end
  end

  // An I/O read also needs its compare event, every older store entry
  // freed, no rollback source this cycle and a good parity, since once
  // offered on AR it cannot be taken back.
  wire first_wait = first_found && slot_state[first_slot] == SLOT_WAIT;
  wire first_io = slot_io[first_slot];
  wire first_parity_bad = slot_req_bad[first_slot];
  wire first_io_seen = slot_owe[first_slot] == {LKS_OUT_CNT_W{1'b0}};
  wire first_io_clear = (slot_older[first_slot] & stb_busy_i) == {LKS_STB_DEPTH{1'b0}};
  wire first_io_ready = first_io_seen && first_io_clear && !first_parity_bad;
  wire first_ready = first_wait && (!first_io || first_io_ready);
  wire bypass = !first_found && accept && !req_we_i && !req_io;

  // No read goes on AR for the first time in the cycle after a rollback source.
  assign cand_valid_o = !rec_stop_i && !rec_fatal_i && !rec_src_any_i && (first_ready || bypass);
  assign cand_io_o = first_found && first_io;
  assign cand_slot_o = first_found ? first_slot : tail;
  assign cand_waddr_o = first_found ? slot_req[first_slot][LKS_WADDR_W-1:0] : req_waddr;
  assign cand_be_o = first_found ? slot_req[first_slot][LKS_WADDR_W+:LKS_BE_W] : req_be_i;
  assign cand_parity_o = first_found ? slot_req[first_slot][REQ_W-1] : req_parity;
  assign cand_older_o = first_found ? slot_older[first_slot] & stb_busy_i : stb_busy_i;

  assign req_parity_err_o = first_wait && first_io && first_io_seen && first_parity_bad;

  // RESPONSE
  // A forwarded result for the head slot is offered in the cycle it arrives.
  // Every slot's response word is checked beside the head select, so only
  // one flag goes through the select.
  reg head_ready;
  reg head_issued;
  reg head_bad;
  reg [RSP_W-1:0] head_rsp;
  integer select;
  always @* begin
    head_ready = 1'b0;
    head_issued = 1'b0;
    head_bad = 1'b0;
    head_rsp = {RSP_W{1'b0}};
    for (select = 0; select < SLOTS; select = select + 1) begin
      if (head_hot[select]) begin
        head_ready = head_ready || slot_state[select] == SLOT_READY;
        head_issued = head_issued || slot_state[select] == SLOT_ISSUED;
        head_bad = head_bad || (slot_state[select] == SLOT_READY && slot_rsp_bad[select]);
        head_rsp = head_rsp | slot_rsp[select];
      end
    end
  end

  wire head_forward = head_issued && lu_valid_i && lu_slot_i == head && lu_kind_i == LKS_LOOKUP_FORWARD;
  wire running = rec_run_i && !rec_fatal_i;
  wire offer = running && (head_ready || head_forward);

  assign rsp_valid_o = offer;
  assign rsp_data_o = head_ready ? head_rsp[LKS_XLEN-1:0] : lu_data_i;
  assign rsp_err_o = head_ready && head_rsp[LKS_XLEN];
  assign rsp_parity_err_o = running && head_bad;

  // SLOT WORDS
  genvar word_slot;
  generate
    for (word_slot = 0; word_slot < SLOTS; word_slot = word_slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] INDEX = word_slot;

      reg [REQ_W-1:0] req_q;
      reg [RSP_W-1:0] rsp_q;
      reg req_bad_q;

      wire issued = slot_state[word_slot] == SLOT_ISSUED;
      wire load = accept && tail == INDEX;
      wire from_r = r_valid_i && r_slot_i == INDEX && issued;
      // Every lookup result is taken, since only a forward makes the slot
      // ready, and this keeps the uncorrectable check of the forwarded word
      // off the load.
      wire from_lookup = lu_valid_i && lu_slot_i == INDEX && issued;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q <= {REQ_W{1'b0}};
          rsp_q <= {RSP_W{1'b0}};
          req_bad_q <= 1'b0;
        end else begin
          if (load) req_q <= {req_parity, req_be_i, req_waddr};
          if (load) begin
            rsp_q <= {RSP_W{1'b0}};
          end else if (from_r) begin
            rsp_q <= {r_parity_i, r_err_i, r_data_i};
          end else if (from_lookup) begin
            rsp_q <= {^lu_data_i, 1'b0, lu_data_i};
          end
          req_bad_q <= ^req_q;
        end
      end

      assign slot_req[word_slot] = req_q;
      assign slot_rsp[word_slot] = rsp_q;
      assign slot_req_bad[word_slot] = req_bad_q;
      assign slot_rsp_bad[word_slot] = ^rsp_q;

      assign slot_state[word_slot] = port_control[word_slot*SLOT_CTL_W+:SLOT_STATE_W];
      assign slot_io[word_slot] = port_control[word_slot*SLOT_CTL_W+IO_LSB];
      assign slot_owe[word_slot] = port_control[word_slot*SLOT_CTL_W+OWE_LSB+:LKS_OUT_CNT_W];
      assign slot_older[word_slot] = port_control[word_slot*SLOT_CTL_W+OLDER_LSB+:LKS_STB_DEPTH];
      assign slot_hold[word_slot] = port_control[word_slot*SLOT_CTL_W+HOLD_LSB+:LKS_STB_DEPTH];
      assign slot_flight[word_slot] = port_control[word_slot*SLOT_CTL_W+FLIGHT_LSB];
    end
  endgenerate

  // NEXT SLOT STATE
  reg [SLOT_STATE_W-1:0] state_d;
  reg io_d;
  reg [LKS_OUT_CNT_W-1:0] owe_d;
  reg [LKS_STB_DEPTH-1:0] older_d;
  reg [LKS_STB_DEPTH-1:0] hold_d;
  reg flight_d;
  integer slot;
  always @* begin
    port_control_d = port_control;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      state_d = slot_state[slot];
      io_d = slot_io[slot];
      owe_d = slot_owe[slot];
      older_d = slot_older[slot] & stb_busy_i;
      hold_d = slot_hold[slot] & stb_busy_i;
      flight_d = slot_flight[slot];

      if (ev_now && slot_owe[slot] != {LKS_OUT_CNT_W{1'b0}}) owe_d = slot_owe[slot] - 1'b1;

      // overlapping entries gone and the first beat back: read again
      if (slot_state[slot] == SLOT_HOLD && hold_d == {LKS_STB_DEPTH{1'b0}} && !slot_flight[slot]) begin
        state_d = SLOT_WAIT;
      end

      if (grant_i && first_found && first_slot == slot[SLOT_W-1:0]) begin
        state_d  = SLOT_ISSUED;
        flight_d = 1'b1;
      end

      if (lu_valid_i && lu_slot_i == slot[SLOT_W-1:0] && slot_state[slot] == SLOT_ISSUED) begin
        if (lu_kind_i == LKS_LOOKUP_FORWARD) begin
          state_d = SLOT_READY;
        end else if (lu_kind_i == LKS_LOOKUP_PARTIAL) begin
          state_d = SLOT_HOLD;
          hold_d  = lu_hits_i & stb_busy_i;
        end
      end

      if (r_valid_i && r_slot_i == slot[SLOT_W-1:0] && slot_state[slot] == SLOT_ISSUED) begin
        state_d = SLOT_READY;
      end
      if (r_done_i && r_slot_i == slot[SLOT_W-1:0]) flight_d = 1'b0;

      if (offer && head_hot[slot]) state_d = SLOT_FREE;

      // A store answers in the next cycle, and a read the bypass takes goes straight to AR.
      if (accept && tail == slot[SLOT_W-1:0]) begin
        io_d = req_io && !req_we_i;
        owe_d = owed + 1'b1 - {{LKS_OUT_CNT_W - 1{1'b0}}, ev_now};
        older_d = stb_busy_i;
        if (req_we_i) begin
          state_d = SLOT_READY;
        end else if (bypass && grant_i) begin
          state_d  = SLOT_ISSUED;
          flight_d = 1'b1;
        end else begin
          state_d = SLOT_WAIT;
        end
      end

      // A stop frees the slots, and reads still on AXI are counted until their beats.
      if (rec_stop_i) state_d = SLOT_FREE;

      port_control_d[slot*SLOT_CTL_W+:SLOT_CTL_W] = {flight_d, hold_d, older_d, owe_d, io_d, state_d};
    end

    if (rec_stop_i) begin
      port_control_d[HEAD_LSB+:SLOTS] = {{SLOTS - 1{1'b0}}, 1'b1};
      port_control_d[TAIL_LSB+:SLOT_W] = {SLOT_W{1'b0}};
      port_control_d[OWED_LSB+:LKS_OUT_CNT_W] = {LKS_OUT_CNT_W{1'b0}};
    end else begin
      port_control_d[HEAD_LSB+:SLOTS] = offer ? {head_hot[SLOTS-2:0], head_hot[SLOTS-1]} : head_hot;
      port_control_d[TAIL_LSB+:SLOT_W] = tail + {{SLOT_W - 1{1'b0}}, accept};
      port_control_d[OWED_LSB+:LKS_OUT_CNT_W] = owed + {{LKS_OUT_CNT_W - 1{1'b0}}, accept} -
          {{LKS_OUT_CNT_W - 1{1'b0}}, ev_now};
    end
  end

endmodule
