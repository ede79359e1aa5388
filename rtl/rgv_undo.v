// Undo log: the raw old words of element groups overwritten by instructions other than the oldest.
`include "rgv_widths.vh"

module rgv_undo #(
    parameter integer OLD_W = `RGV_LANES * `RGV_WORD_W
) (
    input  wire                           clk_i,
    input  wire                           rst_ni,
    input  wire [         `RGV_ROB_W-1:0] head_i,
    input  wire [           `RGV_NWR-1:0] wr_valid_i,
    input  wire [`RGV_NWR*`RGV_EGA_W-1:0] wr_addr_i,
    input  wire [`RGV_NWR*`RGV_ROB_W-1:0] wr_rob_i,
    input  wire [     `RGV_NWR*OLD_W-1:0] wr_old_i,
    output wire [          `RGV_UL_W-1:0] used_o,
    input  wire                           restore_start_i,
    output wire                           restore_last_o,
    output wire [           `RGV_NWR-1:0] restore_o,
    output wire [`RGV_NWR*`RGV_EGA_W-1:0] restore_addr_o,
    output wire [     `RGV_NWR*OLD_W-1:0] restore_old_o
);

  `include "rgv_defines.vh"

  localparam integer DEPTH = RGV_UL_DEPTH;
  localparam integer PTR_W = RGV_UL_W;  // index and wrap bit
  localparam integer IDX_W = PTR_W - 1;
  localparam integer NWR = RGV_NWR;
  localparam integer EGA_W = RGV_EGA_W;
  localparam integer ROB_W = RGV_ROB_W;
  localparam [PTR_W-1:0] ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] TWO = {{(PTR_W - 2) {1'b0}}, 2'd2};

  reg [DEPTH-1:0] ul_valid_q;
  reg [DEPTH*EGA_W-1:0] ul_addr_q;
  reg [DEPTH*ROB_W-1:0] ul_rob_q;
  reg [DEPTH*OLD_W-1:0] ul_old_q;
  reg [PTR_W-1:0] ul_push_q;  // next entry written
  reg [PTR_W-1:0] ul_oldest_q;  // oldest entry not yet reclaimed
  reg [PTR_W-1:0] ul_read_q;  // restore position, one above the next entry restored
  reg ul_busy_q;
  reg [PTR_W-1:0] ul_used_q;  // entries from the oldest to the push pointer, freed ones included

  // PUSHES
  // The oldest instruction is restarted from its own writes, so only younger
  // writers are logged.
  wire [NWR-1:0] ul_push;
  assign ul_push[0] = wr_valid_i[0] && (wr_rob_i[0+:ROB_W] != head_i) && !ul_busy_q;
  assign ul_push[1] = wr_valid_i[1] && (wr_rob_i[ROB_W+:ROB_W] != head_i) && !ul_busy_q;

  wire [IDX_W-1:0] ul_slot0 = ul_push_q[IDX_W-1:0];
  wire [IDX_W-1:0] ul_slot1 = ul_push_q[IDX_W-1:0] + {{(IDX_W - 1) {1'b0}}, ul_push[0]};
  wire [PTR_W-1:0] ul_push_count = {{(PTR_W - 1) {1'b0}}, ul_push[0]} + {{(PTR_W - 1) {1'b0}}, ul_push[1]};

  // RECLAIM AT THE OLD END
  wire [IDX_W-1:0] ul_old0 = ul_oldest_q[IDX_W-1:0];
  wire [IDX_W-1:0] ul_old1 = ul_old0 + {{(IDX_W - 1) {1'b0}}, 1'b1};
  wire ul_reclaim0 = !ul_busy_q && (ul_used_q != {PTR_W{1'b0}}) && !ul_valid_q[ul_old0];
  wire ul_reclaim1 = ul_reclaim0 && (ul_used_q >= TWO) && !ul_valid_q[ul_old1];

  // RESTORE, NEWEST FIRST
  wire [PTR_W-1:0] ul_left = ul_read_q - ul_oldest_q;
  wire ul_has0 = ul_busy_q && (ul_left != {PTR_W{1'b0}});
  wire ul_has1 = ul_busy_q && (ul_left >= TWO);
  wire [IDX_W-1:0] ul_newer = ul_read_q[IDX_W-1:0] - {{(IDX_W - 1) {1'b0}}, 1'b1};
  wire [IDX_W-1:0] ul_older = ul_read_q[IDX_W-1:0] - {{(IDX_W - 2) {1'b0}}, 2'd2};
  wire ul_take0 = ul_has0 && ul_valid_q[ul_newer];
  wire ul_take1 = ul_has1 && ul_valid_q[ul_older];
  wire [EGA_W-1:0] ul_newer_addr = ul_addr_q[ul_newer*EGA_W+:EGA_W];
  wire [EGA_W-1:0] ul_older_addr = ul_addr_q[ul_older*EGA_W+:EGA_W];

  // Both ports never write one EG in a cycle. The older entry holds the value
  // that must remain, so the newer one is dropped.
  wire ul_same = ul_take0 && ul_take1 && (ul_newer_addr == ul_older_addr);

  assign restore_o = {ul_take1, ul_take0 && !ul_same};
  assign restore_addr_o = {ul_older_addr, ul_newer_addr};
  assign restore_old_o = {ul_old_q[ul_older*OLD_W+:OLD_W], ul_old_q[ul_newer*OLD_W+:OLD_W]};
  assign restore_last_o = ul_busy_q && (ul_left <= TWO);

  // ENTRY STATE
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [IDX_W-1:0] INDEX = entry;
      wire set0 = ul_push[0] && (ul_slot0 == INDEX);
      wire set1 = ul_push[1] && (ul_slot1 == INDEX);
      wire freed = ul_valid_q[entry] && (ul_rob_q[entry*ROB_W+:ROB_W] == head_i);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ul_valid_q[entry] <= 1'b0;
          ul_addr_q[entry*EGA_W+:EGA_W] <= {EGA_W{1'b0}};
          ul_rob_q[entry*ROB_W+:ROB_W] <= {ROB_W{1'b0}};
        end else if (restore_last_o) begin
          ul_valid_q[entry] <= 1'b0;
        end else if (set0) begin
          ul_valid_q[entry] <= 1'b1;
          ul_addr_q[entry*EGA_W+:EGA_W] <= wr_addr_i[0+:EGA_W];
          ul_rob_q[entry*ROB_W+:ROB_W] <= wr_rob_i[0+:ROB_W];
        end else if (set1) begin
          ul_valid_q[entry] <= 1'b1;
          ul_addr_q[entry*EGA_W+:EGA_W] <= wr_addr_i[EGA_W+:EGA_W];
          ul_rob_q[entry*ROB_W+:ROB_W] <= wr_rob_i[ROB_W+:ROB_W];
        end else if (freed) begin
          ul_valid_q[entry] <= 1'b0;
        end
      end

      // old words are data, read only behind a valid bit
      always @(posedge clk_i) begin
        if (set0) begin
          ul_old_q[entry*OLD_W+:OLD_W] <= wr_old_i[0+:OLD_W];
        end else if (set1) begin
          ul_old_q[entry*OLD_W+:OLD_W] <= wr_old_i[OLD_W+:OLD_W];
        end
      end
    end
  endgenerate

  // POINTERS
  wire [PTR_W-1:0] ul_reclaim_count = {{(PTR_W - 1) {1'b0}}, ul_reclaim0} +
                                      {{(PTR_W - 1) {1'b0}}, ul_reclaim1};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ul_push_q   <= {PTR_W{1'b0}};
      ul_oldest_q <= {PTR_W{1'b0}};
      ul_read_q   <= {PTR_W{1'b0}};
      ul_busy_q   <= 1'b0;
      ul_used_q   <= {PTR_W{1'b0}};
    end else if (restore_last_o) begin
      ul_push_q   <= {PTR_W{1'b0}};
      ul_oldest_q <= {PTR_W{1'b0}};
      ul_read_q   <= {PTR_W{1'b0}};
      ul_busy_q   <= 1'b0;
      ul_used_q   <= {PTR_W{1'b0}};
    end else if (ul_busy_q) begin
      ul_read_q <= ul_read_q - TWO;
    end else begin
      ul_push_q <= ul_push_q + ul_push_count;
      ul_used_q <= ul_used_q + ul_push_count - ul_reclaim_count;
      if (ul_reclaim1) begin
        ul_oldest_q <= ul_oldest_q + TWO;
      end else if (ul_reclaim0) begin
        ul_oldest_q <= ul_oldest_q + ONE;
      end
      if (restore_start_i) begin
        ul_busy_q <= 1'b1;
        ul_read_q <= ul_push_q + ul_push_count;
      end
    end
  end

  // Occupancy goes out straight from its register, so the arbiter's credit
  // count starts at a flop.
  assign used_o = ul_used_q;

endmodule
