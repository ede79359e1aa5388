// WAR records of an aligned unit's two contexts, in three voted copies, and their write gate.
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
  localparam integer COPIES = 3;
  localparam integer VALID_W = 2 * NAL;  // record valid bits of both contexts
  localparam integer RECROB_W = 2 * NAL * RGV_ROB_W;  // recorded ROB indices of both contexts

  // Only the aligned units can hold a recorded reader, and a unit never records itself.
  wire unused_cpl = &{1'b0, cpl_valid_i[RGV_NUNIT-1:NAL], cpl_rob_i[RGV_NUNIT*RGV_ROB_W-1:NAL*RGV_ROB_W]};

  // VOTE
  // Every copy is rewritten from the vote each cycle, so a single upset is outvoted on the
  // read and repaired at the next edge.
  wire [COPIES*VALID_W-1:0] copy_valid;
  wire [COPIES*RECROB_W-1:0] copy_rob;
  wire [VALID_W-1:0] valid_a = copy_valid[0*VALID_W+:VALID_W];
  wire [VALID_W-1:0] valid_b = copy_valid[1*VALID_W+:VALID_W];
  wire [VALID_W-1:0] valid_c = copy_valid[2*VALID_W+:VALID_W];
  wire [RECROB_W-1:0] rob_a = copy_rob[0*RECROB_W+:RECROB_W];
  wire [RECROB_W-1:0] rob_b = copy_rob[1*RECROB_W+:RECROB_W];
  wire [RECROB_W-1:0] rob_c = copy_rob[2*RECROB_W+:RECROB_W];
  wire [VALID_W-1:0] rec_valid = (valid_a & valid_b) | (valid_a & valid_c) | (valid_b & valid_c);
  wire [RECROB_W-1:0] rec_rob = (rob_a & rob_b) | (rob_a & rob_c) | (rob_b & rob_c);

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
            (cpl_rob_i[u*RGV_ROB_W+:RGV_ROB_W] == rec_rob[(c*NAL+u)*RGV_ROB_W+:RGV_ROB_W]);
      end
    end
  end

  // NEXT RECORDS
  reg [VALID_W-1:0] rec_valid_d;
  reg [RECROB_W-1:0] rec_rob_d;
  integer rc;
  integer ru;
  always @* begin
    rec_valid_d = rec_valid;
    rec_rob_d   = rec_rob;
    if (flush_i) begin
      rec_valid_d = {VALID_W{1'b0}};
    end else begin
      for (rc = 0; rc < 2; rc = rc + 1) begin
        for (ru = 0; ru < NAL; ru = ru + 1) begin
          if (ds_valid_i && (take_ctx_i == rc[0])) begin
            rec_valid_d[rc*NAL+ru] = ds_war_valid_i[ru] && !ds_cpl[ru] && (ru != UNIT);
            rec_rob_d[(rc*NAL+ru)*RGV_ROB_W+:RGV_ROB_W] = ds_war_rob_i[ru*RGV_ROB_W+:RGV_ROB_W];
          end else if (held_cpl[rc*NAL+ru]) begin
            rec_valid_d[rc*NAL+ru] = 1'b0;
          end
        end
      end
    end
  end

  // RECORD COPIES
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg [ VALID_W-1:0] rec_valid_q;
      reg [RECROB_W-1:0] rec_rob_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rec_valid_q <= {VALID_W{1'b0}};
          rec_rob_q   <= {RECROB_W{1'b0}};
        end else begin
          rec_valid_q <= rec_valid_d;
          rec_rob_q   <= rec_rob_d;
        end
      end

      assign copy_valid[copy*VALID_W+:VALID_W] = rec_valid_q;
      assign copy_rob[copy*RECROB_W+:RECROB_W] = rec_rob_q;
    end
  endgenerate

  // GATE
  // A record passes while its unit sequences the reader beyond this element group, or
  // holds it finished in its older context.
  wire [NAL-1:0] sel_valid = seq_ctx_i ? rec_valid[2*NAL-1:NAL] : rec_valid[NAL-1:0];
  wire [NAL*RGV_ROB_W-1:0] sel_rob = seq_ctx_i ? rec_rob[2*NAL*RGV_ROB_W-1:NAL*RGV_ROB_W] :
                                                 rec_rob[NAL*RGV_ROB_W-1:0];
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
