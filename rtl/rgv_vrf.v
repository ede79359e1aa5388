// Vector register file: four lane slices, port arbiter, read stage, write ports and the post-reset clear.
module rgv_vrf #(
    parameter integer NUNIT = 5,
    parameter integer NRD   = 3,
    parameter integer NWR   = 2,
    parameter integer NEG   = 128,
    parameter integer EGA_W = 7,
    parameter integer EG_W  = 128,
    parameter integer ROB_W = 3,
    parameter integer LANES = 4
) (
    input wire clk_i,
    input wire rst_ni,

    // micro-op requests and grants
    input  wire [          NUNIT-1:0] req_valid_i,
    input  wire [      NUNIT*NRD-1:0] req_rd_en_i,
    input  wire [NUNIT*NRD*EGA_W-1:0] req_rd_addr_i,
    input  wire [      NUNIT*NRD-1:0] req_rd_chk_i,
    input  wire [          NUNIT-1:0] req_wr_en_i,
    input  wire [    NUNIT*EGA_W-1:0] req_wr_addr_i,
    input  wire [    NUNIT*ROB_W-1:0] req_rob_i,
    input  wire [    NUNIT*NUNIT-1:0] req_prod_i,
    output wire [          NUNIT-1:0] gnt_o,
    input  wire                       gnt_hold_i,
    input  wire [          ROB_W-1:0] rob_head_i,
    input  wire [            NEG-1:0] sb_ready_i,

    // operands and write-back
    output wire [NUNIT*NRD*EG_W-1:0] opd_o,
    input  wire [    NUNIT*EG_W-1:0] wb_data_i,
    input  wire [    NUNIT*EG_W-1:0] wb_bmask_i,
    output wire [           NWR-1:0] wp_valid_o,
    output wire [     NWR*EGA_W-1:0] wp_addr_o,
    output wire [     NWR*ROB_W-1:0] wp_rob_o,
    output wire                      clear_busy_o,

    // radiation reports
    output reg                      rd_err_single_o,
    output reg                      rd_err_double_o,
    output reg  [        EGA_W-1:0] rd_err_addr_o,
    output reg  [$clog2(LANES)-1:0] rd_err_lane_o,
    output wire                     rd_guard_fail_o
);

  `include "rgv_defines.vh"

  localparam integer LANE_W = RGV_LANE_W;
  localparam integer CHECK_W = RGV_ECC_W;
  localparam integer WORD_W = RGV_WORD_W;
  localparam integer UNIT_W = RGV_UNIT_W;
  localparam integer DEPTH = RGV_LAT_MAX;
  localparam integer NSRC = NRD + NWR;
  localparam integer NSLOT = NUNIT * NRD;
  localparam integer LANE_IDX_W = $clog2(LANES);
  localparam integer CLEAR_CYCLES = RGV_CLEAR_CYCLES;
  localparam integer CLEAR_W = $clog2(CLEAR_CYCLES);
  localparam integer CLEAR_LAST_COUNT = CLEAR_CYCLES - 1;
  localparam [CLEAR_W-1:0] CLEAR_LAST = CLEAR_LAST_COUNT[CLEAR_W-1:0];

  // ARBITER
  wire [NRD-1:0] rd_valid_rd;
  wire [NRD*NEG-1:0] rd_sel_rd;
  wire [NRD*EGA_W-1:0] rd_addr_rd;
  wire [NRD-1:0] rd_chk_rd;
  wire [NSLOT*NSRC-1:0] opd_src_rd;
  wire [NWR-1:0] due_valid;
  wire [NWR*UNIT_W-1:0] due_unit;
  wire [NWR*EGA_W-1:0] due_addr;
  wire [NWR*ROB_W-1:0] due_rob;
  wire [NWR-1:0] next_valid;
  wire [NWR*EGA_W-1:0] next_addr;
  reg clear_busy_q;

  rgv_vrf_arb #(
      .NUNIT (NUNIT),
      .NRD   (NRD),
      .NWR   (NWR),
      .NEG   (NEG),
      .EGA_W (EGA_W),
      .ROB_W (ROB_W),
      .UNIT_W(UNIT_W),
      .DEPTH (DEPTH)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_rd_en_i  (req_rd_en_i),
      .req_rd_addr_i(req_rd_addr_i),
      .req_rd_chk_i (req_rd_chk_i),
      .req_wr_en_i  (req_wr_en_i),
      .req_wr_addr_i(req_wr_addr_i),
      .req_rob_i    (req_rob_i),
      .req_prod_i   (req_prod_i),
      .gnt_o        (gnt_o),
      .gnt_hold_i   (gnt_hold_i),
      .clear_busy_i (clear_busy_q),
      .rob_head_i   (rob_head_i),
      .sb_ready_i   (sb_ready_i),
      .rd_valid_o   (rd_valid_rd),
      .rd_sel_o     (rd_sel_rd),
      .rd_addr_o    (rd_addr_rd),
      .rd_chk_o     (rd_chk_rd),
      .opd_src_o    (opd_src_rd),
      .due_valid_o  (due_valid),
      .due_unit_o   (due_unit),
      .due_addr_o   (due_addr),
      .due_rob_o    (due_rob),
      .next_valid_o (next_valid),
      .next_addr_o  (next_addr)
  );

  // POST-RESET CLEAR
  // Port p writes EG 2c+p in clear cycle c. Grants are held off until the
  // sweep ends, so no reservation can meet it.
  reg [CLEAR_W-1:0] clear_count_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q  <= 1'b1;
      clear_count_q <= {CLEAR_W{1'b0}};
    end else if (clear_busy_q) begin
      clear_count_q <= clear_count_q + 1'b1;
      if (clear_count_q == CLEAR_LAST) clear_busy_q <= 1'b0;
    end
  end

  assign clear_busy_o = clear_busy_q;

  // WRITE-PORT SELECTS
  // Entry 1 of a port's reservations is written next cycle: its address
  // selects the old-word read now and becomes the registered write select.
  wire [NWR*NEG-1:0] old_sel_wb;
  reg [NWR*NEG-1:0] wr_sel_q;
  wire [NWR-1:0] wp_valid_wb;
  wire [NWR*EGA_W-1:0] wp_addr_wb;
  wire [NWR*EG_W-1:0] wp_merged;
  wire [NWR*LANES*WORD_W-1:0] wp_word;
  wire [NWR*EG_W-1:0] wp_chain;
  wire [LANES*NWR*WORD_W-1:0] lane_old_word;

  genvar port;
  genvar address;
  genvar lane;
  genvar other;
  generate
    for (port = 0; port < NWR; port = port + 1) begin : g_port
      localparam [NEG-1:0] CLEAR_FIRST = {{(NEG - 1) {1'b0}}, 1'b1} << port;
      wire [EGA_W-1:0] old_addr = next_addr[port*EGA_W+:EGA_W];
      wire [NWR-1:0] bypass_hit;
      wire [LANES*WORD_W-1:0] old_word;

      for (address = 0; address < NEG; address = address + 1) begin : g_old_sel
        localparam [EGA_W-1:0] ADDRESS = address;
        assign old_sel_wb[port*NEG+address] = next_valid[port] && old_addr == ADDRESS;
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) wr_sel_q[port*NEG+:NEG] <= CLEAR_FIRST;
        else if (clear_busy_q) wr_sel_q[port*NEG+:NEG] <= wr_sel_q[port*NEG+:NEG] << NWR;
        else wr_sel_q[port*NEG+:NEG] <= old_sel_wb[port*NEG+:NEG];
      end

      for (other = 0; other < NWR; other = other + 1) begin : g_bypass
        assign bypass_hit[other] = due_valid[other] && due_addr[other*EGA_W+:EGA_W] == old_addr;
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_old_lane
        assign old_word[lane*WORD_W+:WORD_W] = lane_old_word[(lane*NWR+port)*WORD_W+:WORD_W];
      end

      rgv_vrf_wport #(
          .NUNIT  (NUNIT),
          .NWR    (NWR),
          .LANES  (LANES),
          .LANE_W (LANE_W),
          .CHECK_W(CHECK_W),
          .UNIT_W (UNIT_W)
      ) u_wport (
          .clk_i        (clk_i),
          .old_en_i     (next_valid[port]),
          .old_word_i   (old_word),
          .bypass_hit_i (bypass_hit),
          .bypass_data_i(wp_merged),
          .wr_valid_i   (due_valid[port]),
          .wr_unit_i    (due_unit[port*UNIT_W+:UNIT_W]),
          .wb_data_i    (wb_data_i),
          .wb_bmask_i   (wb_bmask_i),
          .clear_i      (clear_busy_q),
          .merged_o     (wp_merged[port*EG_W+:EG_W]),
          .word_o       (wp_word[port*LANES*WORD_W+:LANES*WORD_W]),
          .chain_o      (wp_chain[port*EG_W+:EG_W])
      );

    end
  endgenerate

  // scoreboard report, also the test-access names
  assign wp_valid_wb = due_valid;
  assign wp_addr_wb = due_addr;
  assign wp_valid_o = wp_valid_wb;
  assign wp_rob_o = due_rob;
  assign wp_addr_o = wp_addr_wb;

  // LANE SLICES
  wire [LANES*NRD*WORD_W-1:0] lane_rd_word;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [NWR*WORD_W-1:0] wr_word;

      for (port = 0; port < NWR; port = port + 1) begin : g_wr_word
        assign wr_word[port*WORD_W+:WORD_W] = wp_word[(port*LANES+lane)*WORD_W+:WORD_W];
      end

      rgv_vrf_lane #(
          .NRD   (NRD),
          .NWR   (NWR),
          .NEG   (NEG),
          .WORD_W(WORD_W)
      ) u_lane (
          .clk_i     (clk_i),
          .rd_sel_i  (rd_sel_rd),
          .rd_word_o (lane_rd_word[lane*NRD*WORD_W+:NRD*WORD_W]),
          .old_sel_i (old_sel_wb),
          .old_word_o(lane_old_word[lane*NWR*WORD_W+:NWR*WORD_W]),
          .wr_sel_i  (wr_sel_q),
          .wr_word_i (wr_word)
      );
    end
  endgenerate

  // READ STAGE
  // The raw word goes to the operands. The syndrome and corrected word are
  // computed beside it and registered for the report and the scrub write.
  wire [NRD*EG_W-1:0] rd_data_rd;
  wire [NRD*LANES-1:0] rd_single_rd;
  wire [NRD*LANES-1:0] rd_double_rd;
  wire [NRD*LANES*CHECK_W-1:0] rd_syndrome_rd;
  wire [NRD*EG_W-1:0] rd_fixed_rd;

  genvar rd_port;
  generate
    for (rd_port = 0; rd_port < NRD; rd_port = rd_port + 1) begin : g_read
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_read_lane
        wire [WORD_W-1:0] word = lane_rd_word[(lane*NRD+rd_port)*WORD_W+:WORD_W];

        assign rd_data_rd[rd_port*EG_W+lane*LANE_W+:LANE_W] = word[LANE_W-1:0];

        rgv_secded_dec #(
            .DATA_W (LANE_W),
            .CHECK_W(CHECK_W)
        ) u_dec (
            .word_i    (word),
            .syndrome_o(rd_syndrome_rd[(rd_port*LANES+lane)*CHECK_W+:CHECK_W]),
            .single_o  (rd_single_rd[rd_port*LANES+lane]),
            .double_o  (rd_double_rd[rd_port*LANES+lane]),
            .data_o    (rd_fixed_rd[rd_port*EG_W+lane*LANE_W+:LANE_W])
        );
      end
    end
  endgenerate

  // OPERAND REGISTERS
  reg [NSLOT*EG_W-1:0] opd_q;

  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_opd
      wire [NSRC-1:0] source = opd_src_rd[slot*NSRC+:NSRC];
      reg [EG_W-1:0] operand;
      integer src;

      always @* begin
        operand = {EG_W{1'b0}};
        for (src = 0; src < NRD; src = src + 1) begin
          operand = operand | ({EG_W{source[src]}} & rd_data_rd[src*EG_W+:EG_W]);
        end
        for (src = 0; src < NWR; src = src + 1) begin
          operand = operand | ({EG_W{source[NRD+src]}} & wp_chain[src*EG_W+:EG_W]);
        end
      end

      always @(posedge clk_i) begin
        if (|source) opd_q[slot*EG_W+:EG_W] <= operand;
      end
    end
  endgenerate

  assign opd_o = opd_q;

  // CHECK RESULTS
  // The corrected words and syndromes are held for the scrub write, which is
  // not built yet.
  reg [NRD*LANES-1:0] rd_single_q;
  reg [NRD*LANES-1:0] rd_double_q;
  reg [NRD*EGA_W-1:0] rd_err_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NRD*LANES*CHECK_W-1:0] rd_syndrome_q;
  reg [NRD*EG_W-1:0] rd_fixed_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NRD*LANES-1:0] rd_lanes_valid;
  integer valid_port;

  always @* begin
    for (valid_port = 0; valid_port < NRD; valid_port = valid_port + 1) begin
      rd_lanes_valid[valid_port*LANES+:LANES] = {LANES{rd_valid_rd[valid_port]}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_single_q   <= {NRD * LANES{1'b0}};
      rd_double_q   <= {NRD * LANES{1'b0}};
      rd_err_addr_q <= {NRD * EGA_W{1'b0}};
    end else begin
      rd_single_q   <= rd_single_rd & rd_lanes_valid;
      rd_double_q   <= rd_double_rd & rd_lanes_valid;
      rd_err_addr_q <= rd_addr_rd;
    end
  end

  always @(posedge clk_i) begin
    rd_syndrome_q <= rd_syndrome_rd;
    rd_fixed_q <= rd_fixed_rd;
  end

  // ERROR REPORT
  // A double error outranks a single one. The lowest failing port gives the
  // address and its lowest failing lane the lane.
  reg report_found;
  integer report_port;
  integer report_lane;

  always @* begin
    rd_err_single_o = |rd_single_q;
    rd_err_double_o = |rd_double_q;
    rd_err_addr_o = {EGA_W{1'b0}};
    rd_err_lane_o = {LANE_IDX_W{1'b0}};
    report_found = 1'b0;
    for (report_port = 0; report_port < NRD; report_port = report_port + 1) begin
      for (report_lane = 0; report_lane < LANES; report_lane = report_lane + 1) begin
        if (!report_found && rd_double_q[report_port*LANES+report_lane]) begin
          report_found  = 1'b1;
          rd_err_addr_o = rd_err_addr_q[report_port*EGA_W+:EGA_W];
          rd_err_lane_o = report_lane[LANE_IDX_W-1:0];
        end
      end
    end
    for (report_port = 0; report_port < NRD; report_port = report_port + 1) begin
      for (report_lane = 0; report_lane < LANES; report_lane = report_lane + 1) begin
        if (!report_found && rd_single_q[report_port*LANES+report_lane]) begin
          report_found  = 1'b1;
          rd_err_addr_o = rd_err_addr_q[report_port*EGA_W+:EGA_W];
          rd_err_lane_o = report_lane[LANE_IDX_W-1:0];
        end
      end
    end
  end

  // GUARD VOTE
  // A checked read served from the array must still see its ready bit in RD.
  reg guard_fail;
  integer guard_port;

  always @* begin
    guard_fail = 1'b0;
    for (guard_port = 0; guard_port < NRD; guard_port = guard_port + 1) begin
      if (rd_valid_rd[guard_port] && rd_chk_rd[guard_port]
          && (|(rd_sel_rd[guard_port*NEG+:NEG] & ~sb_ready_i)))
        guard_fail = 1'b1;
    end
  end

  assign rd_guard_fail_o = guard_fail;

endmodule
