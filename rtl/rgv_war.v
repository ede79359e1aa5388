// WAR records of the two instruction contexts of an aligned unit and the write gate they form.
`include "rgv_widths.vh"

module rgv_war #(
    parameter integer UNIT = 0
) (
    input  wire                             clk_i,
    input  wire                             rst_ni,
    input  wire                             flush_i,
    // dispatch into the free context
    input  wire                             ds_valid_i,
    input  wire                             take_ctx_i,
    input  wire [             `RGV_NAL-1:0] ds_war_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ds_war_rob_i,
    // completions of every unit
    input  wire [           `RGV_NUNIT-1:0] cpl_valid_i,
    input  wire [`RGV_NUNIT*`RGV_ROB_W-1:0] cpl_rob_i,
    // published positions of the aligned units
    input  wire [             `RGV_NAL-1:0] ex_pub_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_rob_i,
    input  wire [  `RGV_NAL*`RGV_POS_W-1:0] ex_pub_pos_i,
    input  wire [             `RGV_NAL-1:0] ex_pub_done_valid_i,
    input  wire [  `RGV_NAL*`RGV_ROB_W-1:0] ex_pub_done_rob_i,
    // gate of the sequenced context at its present element group
    input  wire                             seq_ctx_i,
    input  wire [           `RGV_GEG_W-1:0] seq_pos_i,
    output wire                             seq_ok_o
);

  `include "rgv_defines.vh"

  localparam integer NAL = 3;  // aligned units: ALU 0, ALU 1, multiply
  localparam integer POS_W = RGV_GEG_W + 1;  // published position, 0 to 32

  // Only the aligned units can hold a recorded reader, and a unit never records itself.
  wire unused_cpl = &{1'b0, cpl_valid_i[RGV_NUNIT-1:NAL], cpl_rob_i[RGV_NUNIT*RGV_ROB_W-1:NAL*RGV_ROB_W]};

  reg [2*NAL-1:0] rec_valid_q;
  reg [2*NAL*RGV_ROB_W-1:0] rec_rob_q;

  // RECORD CLEAR
  // A completion of the recorded instruction clears the record, also in the cycle the
  // record is taken, because the issue unit sees that completion only a cycle later.
  reg [NAL-1:0] ds_cpl;
  reg [2*NAL-1:0] held_cpl;
  integer u;
  integer c;
  always @* begin
    for (u = 0; u < NAL; u = u + 1) begin
      ds_cpl[u] = cpl_valid_i[u] && (cpl_rob_i[u*RGV_ROB_W+:RGV_ROB_W] == ds_war_rob_i[u*RGV_ROB_W+:RGV_ROB_W]);
      for (c = 0; c < 2; c = c + 1) begin
        held_cpl[c*NAL+u] = cpl_valid_i[u] &&
            (cpl_rob_i[u*RGV_ROB_W+:RGV_ROB_W] == rec_rob_q[(c*NAL+u)*RGV_ROB_W+:RGV_ROB_W]);
      end
    end
  end

  // RECORDS
  integer rc;
  integer ru;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= {2 * NAL{1'b0}};
      rec_rob_q   <= {2 * NAL * RGV_ROB_W{1'b0}};
    end else if (flush_i) begin
      rec_valid_q <= {2 * NAL{1'b0}};
    end else begin
      for (rc = 0; rc < 2; rc = rc + 1) begin
        for (ru = 0; ru < NAL; ru = ru + 1) begin
          if (ds_valid_i && (take_ctx_i == rc[0])) begin
            rec_valid_q[rc*NAL+ru] <= ds_war_valid_i[ru] && !ds_cpl[ru] && (ru != UNIT);
            rec_rob_q[(rc*NAL+ru)*RGV_ROB_W+:RGV_ROB_W] <= ds_war_rob_i[ru*RGV_ROB_W+:RGV_ROB_W];
          end else if (held_cpl[rc*NAL+ru]) begin
            rec_valid_q[rc*NAL+ru] <= 1'b0;
          end
        end
      end
    end
  end

  // GATE
  // A record passes while its unit sequences the reader beyond this element group, or
  // holds it finished in its older context.
  wire [NAL-1:0] sel_valid = seq_ctx_i ? rec_valid_q[2*NAL-1:NAL] : rec_valid_q[NAL-1:0];
  wire [NAL*RGV_ROB_W-1:0] sel_rob = seq_ctx_i ? rec_rob_q[2*NAL*RGV_ROB_W-1:NAL*RGV_ROB_W] :
                                                 rec_rob_q[NAL*RGV_ROB_W-1:0];
  reg [NAL-1:0] rec_pass;
  integer gu;
  always @* begin
    for (gu = 0; gu < NAL; gu = gu + 1) begin
      rec_pass[gu] = !sel_valid[gu] ||
          (ex_pub_valid_i[gu] && (ex_pub_rob_i[gu*RGV_ROB_W+:RGV_ROB_W] == sel_rob[gu*RGV_ROB_W+:RGV_ROB_W]) &&
           (ex_pub_pos_i[gu*POS_W+:POS_W] > {1'b0, seq_pos_i})) ||
          (ex_pub_done_valid_i[gu] && (ex_pub_done_rob_i[gu*RGV_ROB_W+:RGV_ROB_W] == sel_rob[gu*RGV_ROB_W+:RGV_ROB_W]));
    end
  end

  assign seq_ok_o = &rec_pass;

endmodule
