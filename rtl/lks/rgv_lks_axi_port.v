// One core port of the AXI manager: request slots in order, the AR candidate and the ordered response.
module rgv_lks_axi_port (
    clk_i,
    rst_ni,
    req_valid_i,
    req_ready_o,
    req_addr_i,
    req_we_i,
    req_be_i,
    req_wdata_i,
    rsp_valid_o,
    rsp_data_o,
    rsp_err_o,
    ev_i,
    rec_src_any_i,
    rec_run_i,
    rec_stop_i,
    rec_fatal_i,
    io_en_i,
    io_base_i,
    io_mask_i,
    stb_empty_i,
    stb_full_i,
    stb_busy_i,
    st_valid_o,
    st_waddr_o,
    st_be_o,
    st_data_o,
    st_parity_o,
    cand_valid_o,
    cand_io_o,
    cand_slot_o,
    cand_waddr_o,
    cand_be_o,
    cand_parity_o,
    cand_older_o,
    grant_i,
    lu_valid_i,
    lu_slot_i,
    lu_kind_i,
    lu_data_i,
    lu_hits_i,
    r_valid_i,
    r_slot_i,
    r_data_i,
    r_err_i,
    r_parity_i,
    parity_err_o
);

  `include "rgv_lks_defs.vh"

  localparam integer SLOTS = LKS_PORT_OUTSTANDING;
  localparam integer SLOT_W = 2;
  localparam integer SLOT_CNT_W = 3;

  // SLOT STATES
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_WAIT = 3'd1;  // waiting for AR
  localparam [2:0] SLOT_ISSUED = 3'd2;  // on AR or in flight
  localparam [2:0] SLOT_HOLD = 3'd3;  // partial overlap, waiting for the entries to go
  localparam [2:0] SLOT_READY = 3'd4;  // response held
  localparam integer SLOT_STATE_W = 3;

  input wire clk_i;
  input wire rst_ni;

  // core port
  input wire req_valid_i;
  output wire req_ready_o;
  // Addresses are word aligned by the core contract.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LKS_XLEN-1:0] req_addr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire req_we_i;
  input wire [LKS_BE_W-1:0] req_be_i;
  input wire [LKS_XLEN-1:0] req_wdata_i;
  output wire rsp_valid_o;
  output wire [LKS_XLEN-1:0] rsp_data_o;
  output wire rsp_err_o;

  // compare event of this port, recovery and configuration
  input wire ev_i;
  input wire rec_src_any_i;
  input wire rec_run_i;
  input wire rec_stop_i;
  input wire rec_fatal_i;
  input wire io_en_i;
  input wire [LKS_WADDR_W-1:0] io_base_i;
  input wire [LKS_WADDR_W-1:0] io_mask_i;

  // store buffer
  input wire stb_empty_i;
  input wire stb_full_i;
  input wire [LKS_STB_DEPTH-1:0] stb_busy_i;
  output wire st_valid_o;
  output wire [LKS_WADDR_W-1:0] st_waddr_o;
  output wire [LKS_BE_W-1:0] st_be_o;
  output wire [LKS_XLEN-1:0] st_data_o;
  output wire st_parity_o;

  // oldest read waiting for AR
  output wire cand_valid_o;
  output wire cand_io_o;
  output wire [SLOT_W-1:0] cand_slot_o;
  output wire [LKS_WADDR_W-1:0] cand_waddr_o;
  output wire [LKS_BE_W-1:0] cand_be_o;
  output wire cand_parity_o;
  output wire [LKS_STB_DEPTH-1:0] cand_older_o;
  input wire grant_i;

  // lookup result and R beat of one of this port's slots
  input wire lu_valid_i;
  input wire [SLOT_W-1:0] lu_slot_i;
  input wire [LKS_LOOKUP_W-1:0] lu_kind_i;
  input wire [LKS_XLEN-1:0] lu_data_i;
  input wire [LKS_STB_DEPTH-1:0] lu_hits_i;
  input wire r_valid_i;
  input wire [SLOT_W-1:0] r_slot_i;
  input wire [LKS_XLEN-1:0] r_data_i;
  input wire r_err_i;
  input wire r_parity_i;  // even parity over data and error
  output wire parity_err_o;

  // SLOTS
  reg [SLOT_STATE_W-1:0] slot_state_q[0:SLOTS-1];
  reg slot_io_q[0:SLOTS-1];
  reg [LKS_OUT_CNT_W-1:0] slot_io_wait_q[0:SLOTS-1];  // events still owed before an I/O read
  reg [LKS_WADDR_W-1:0] slot_waddr_q[0:SLOTS-1];
  reg [LKS_BE_W-1:0] slot_be_q[0:SLOTS-1];
  reg slot_parity_q[0:SLOTS-1];  // over word address and byte enables
  reg [LKS_STB_DEPTH-1:0] slot_older_q[0:SLOTS-1];
  reg [LKS_STB_DEPTH-1:0] slot_hold_q[0:SLOTS-1];
  reg [LKS_XLEN-1:0] slot_data_q[0:SLOTS-1];
  reg slot_err_q[0:SLOTS-1];
  reg slot_rparity_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_bad_q;  // request parity of the stored fields failed in the last cycle
  reg [SLOT_W-1:0] head_q;
  reg [SLOT_W-1:0] tail_q;
  reg [LKS_OUT_CNT_W-1:0] owed_q;  // accepted requests whose compare event has not come

  // OCCUPANCY
  reg [SLOT_CNT_W-1:0] port_used;
  reg [SLOT_CNT_W-1:0] port_waiting;
  integer count_slot;
  always @* begin
    port_used = {SLOT_CNT_W{1'b0}};
    port_waiting = {SLOT_CNT_W{1'b0}};
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin
      if (slot_state_q[count_slot] != SLOT_FREE) port_used = port_used + 1'b1;
      if (slot_state_q[count_slot] == SLOT_WAIT || slot_state_q[count_slot] == SLOT_HOLD) begin
        port_waiting = port_waiting + 1'b1;
      end
    end
  end

  assign req_ready_o = rec_run_i && !rec_fatal_i && port_used < SLOTS[SLOT_CNT_W-1:0] &&
      port_waiting < LKS_PORT_WAITING[SLOT_CNT_W-1:0] && !stb_full_i;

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
    first_slot  = head_q;
    first_found = 1'b0;
    for (scan = SLOTS - 1; scan >= 0; scan = scan - 1) begin
      if (slot_state_q[head_q+scan[SLOT_W-1:0]] == SLOT_WAIT ||
          slot_state_q[head_q+scan[SLOT_W-1:0]] == SLOT_HOLD) begin
        first_slot  = head_q + scan[SLOT_W-1:0];
        first_found = 1'b1;
      end
    end
  end

  // An I/O read also needs its compare event, an empty store buffer, no
  // rollback source this cycle and a good parity, since once offered on AR
  // it cannot be taken back.
  wire first_wait = first_found && slot_state_q[first_slot] == SLOT_WAIT;
  wire first_io = slot_io_q[first_slot];
  wire first_parity_bad = slot_bad_q[first_slot];
  wire first_io_seen = slot_io_wait_q[first_slot] == {LKS_OUT_CNT_W{1'b0}};
  wire first_io_ready = first_io_seen && stb_empty_i && !rec_src_any_i && !first_parity_bad;
  wire first_ready = first_wait && (!first_io || first_io_ready);
  wire bypass = !first_found && accept && !req_we_i && !req_io;

  assign cand_valid_o = !rec_stop_i && !rec_fatal_i && (first_ready || bypass);
  assign cand_io_o = first_found && first_io;
  assign cand_slot_o = first_found ? first_slot : tail_q;
  assign cand_waddr_o = first_found ? slot_waddr_q[first_slot] : req_waddr;
  assign cand_be_o = first_found ? slot_be_q[first_slot] : req_be_i;
  assign cand_parity_o = first_found ? slot_parity_q[first_slot] : req_parity;
  assign cand_older_o = first_found ? slot_older_q[first_slot] & stb_busy_i : stb_busy_i;

  wire io_parity_err = first_wait && first_io && first_io_seen && first_parity_bad;

  // The request parity of every slot is checked into a register, which is
  // early enough because an I/O read waits for its compare event anyway.
  integer check_slot;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_bad_q <= {SLOTS{1'b0}};
    end else begin
      for (check_slot = 0; check_slot < SLOTS; check_slot = check_slot + 1) begin
        slot_bad_q[check_slot] <= ^{slot_waddr_q[check_slot], slot_be_q[check_slot], slot_parity_q[check_slot]};
      end
    end
  end

  // RESPONSE
  // A forwarded result for the head slot is offered in the cycle it arrives.
  wire head_ready = slot_state_q[head_q] == SLOT_READY;
  wire head_forward = slot_state_q[head_q] == SLOT_ISSUED && lu_valid_i && lu_slot_i == head_q &&
      lu_kind_i == LKS_LOOKUP_FORWARD;
  wire offer = rec_run_i && !rec_fatal_i && (head_ready || head_forward);
  wire [LKS_XLEN-1:0] offer_data = head_ready ? slot_data_q[head_q] : lu_data_i;
  wire offer_err = head_ready && slot_err_q[head_q];
  wire offer_parity = head_ready ? slot_rparity_q[head_q] : ^lu_data_i;

  assign rsp_valid_o = offer;
  assign rsp_data_o  = offer_data;
  assign rsp_err_o   = offer_err;

  // The offered response is checked in the next cycle, to keep the parity
  // tree off the path from the head slot to the port.
  reg check_valid_q;
  reg [LKS_XLEN-1:0] check_data_q;
  reg check_err_q;
  reg check_parity_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_data_q <= {LKS_XLEN{1'b0}};
      check_err_q <= 1'b0;
      check_parity_q <= 1'b0;
    end else begin
      check_valid_q <= offer;
      check_data_q <= offer_data;
      check_err_q <= offer_err;
      check_parity_q <= offer_parity;
    end
  end

  assign parity_err_o = io_parity_err || (check_valid_q && (^{check_data_q, check_err_q, check_parity_q}));

  // SLOT UPDATE
  integer slot;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= {SLOT_W{1'b0}};
      tail_q <= {SLOT_W{1'b0}};
      owed_q <= {LKS_OUT_CNT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_state_q[slot] <= SLOT_FREE;
        slot_io_q[slot] <= 1'b0;
        slot_io_wait_q[slot] <= {LKS_OUT_CNT_W{1'b0}};
        slot_waddr_q[slot] <= {LKS_WADDR_W{1'b0}};
        slot_be_q[slot] <= {LKS_BE_W{1'b0}};
        slot_parity_q[slot] <= 1'b0;
        slot_older_q[slot] <= {LKS_STB_DEPTH{1'b0}};
        slot_hold_q[slot] <= {LKS_STB_DEPTH{1'b0}};
        slot_data_q[slot] <= {LKS_XLEN{1'b0}};
        slot_err_q[slot] <= 1'b0;
        slot_rparity_q[slot] <= 1'b0;
      end
    end else if (rec_stop_i) begin
      head_q <= {SLOT_W{1'b0}};
      tail_q <= {SLOT_W{1'b0}};
      owed_q <= {LKS_OUT_CNT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_state_q[slot] <= SLOT_FREE;
      end
    end else begin
      owed_q <= owed_q + {{LKS_OUT_CNT_W - 1{1'b0}}, accept} - {{LKS_OUT_CNT_W - 1{1'b0}}, ev_now};

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_older_q[slot] <= slot_older_q[slot] & stb_busy_i;
        slot_hold_q[slot]  <= slot_hold_q[slot] & stb_busy_i;
        if (ev_now && slot_io_wait_q[slot] != {LKS_OUT_CNT_W{1'b0}}) begin
          slot_io_wait_q[slot] <= slot_io_wait_q[slot] - 1'b1;
        end

        // overlapping entries gone: read again
        if (slot_state_q[slot] == SLOT_HOLD && (slot_hold_q[slot] & stb_busy_i) == {LKS_STB_DEPTH{1'b0}}) begin
          slot_state_q[slot] <= SLOT_WAIT;
        end

        if (grant_i && cand_slot_o == slot[SLOT_W-1:0] && first_found) begin
          slot_state_q[slot] <= SLOT_ISSUED;
        end

        if (lu_valid_i && lu_slot_i == slot[SLOT_W-1:0] && slot_state_q[slot] == SLOT_ISSUED) begin
          if (lu_kind_i == LKS_LOOKUP_FORWARD) begin
            slot_state_q[slot] <= SLOT_READY;
            slot_data_q[slot] <= lu_data_i;
            slot_err_q[slot] <= 1'b0;
            slot_rparity_q[slot] <= ^lu_data_i;
          end else if (lu_kind_i == LKS_LOOKUP_PARTIAL) begin
            slot_state_q[slot] <= SLOT_HOLD;
            slot_hold_q[slot]  <= lu_hits_i & stb_busy_i;
          end
        end

        if (r_valid_i && r_slot_i == slot[SLOT_W-1:0] && slot_state_q[slot] == SLOT_ISSUED) begin
          slot_state_q[slot] <= SLOT_READY;
          slot_data_q[slot] <= r_data_i;
          slot_err_q[slot] <= r_err_i;
          slot_rparity_q[slot] <= r_parity_i;
        end

        if (offer && head_q == slot[SLOT_W-1:0]) begin
          slot_state_q[slot] <= SLOT_FREE;
        end

        // A store answers in the next cycle, and a read the bypass takes goes straight to AR.
        if (accept && tail_q == slot[SLOT_W-1:0]) begin
          slot_io_q[slot] <= req_io && !req_we_i;
          slot_io_wait_q[slot] <= owed_q + 1'b1 - {{LKS_OUT_CNT_W - 1{1'b0}}, ev_now};
          slot_waddr_q[slot] <= req_waddr;
          slot_be_q[slot] <= req_be_i;
          slot_parity_q[slot] <= req_parity;
          slot_older_q[slot] <= stb_busy_i;
          slot_data_q[slot] <= {LKS_XLEN{1'b0}};
          slot_err_q[slot] <= 1'b0;
          slot_rparity_q[slot] <= 1'b0;
          if (req_we_i) begin
            slot_state_q[slot] <= SLOT_READY;
          end else if (bypass && grant_i) begin
            slot_state_q[slot] <= SLOT_ISSUED;
          end else begin
            slot_state_q[slot] <= SLOT_WAIT;
          end
        end
      end

      if (accept) tail_q <= tail_q + 1'b1;
      if (offer) head_q <= head_q + 1'b1;
    end
  end

endmodule
