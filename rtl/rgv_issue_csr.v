// Vector CSRs of the issue unit with their reads, writes, vset updates and trap restore.
`include "rgv_widths.vh"

module rgv_issue_csr #(
    parameter integer VTYPE_BITS_W = `RGV_VTYPE_W - 1  // vtype without vill
) (
    input  wire                      clk_i,
    input  wire                      rst_ni,
    // dispatch-stage instruction
    input  wire [`RGV_CSR_NUM_W-1:0] csr_num_i,
    input  wire [               1:0] csr_func_i,
    input  wire [ `RGV_VSTART_W-1:0] csr_src_i,
    input  wire                      csr_we_i,
    input  wire                      vset_we_i,
    input  wire                      vset_vill_i,
    input  wire [  VTYPE_BITS_W-1:0] vset_vtype_i,
    input  wire [     `RGV_VL_W-1:0] vset_vl_i,
    input  wire                      vector_done_i,
    // commit and traps
    input  wire                      cmt_valid_i,
    input  wire                      cmt_vxsat_i,
    input  wire                      cmt_trap_i,
    input  wire [ `RGV_VSTART_W-1:0] cmt_trap_vstart_i,
    input  wire [  `RGV_VTYPE_W-1:0] cmt_trap_vtype_i,
    input  wire [     `RGV_VL_W-1:0] cmt_trap_vl_i,
    // vector state
    output wire                      vill_o,
    output wire [  VTYPE_BITS_W-1:0] vtype_o,
    output wire [     `RGV_VL_W-1:0] vl_o,
    output wire [ `RGV_VSTART_W-1:0] vstart_o,
    output wire [   `RGV_VXRM_W-1:0] vxrm_o,
    output wire [     `RGV_XLEN-1:0] csr_old_o,
    output wire                      vstart_write_o,
    output wire                      vxrm_write_o
);

  `include "rgv_defines.vh"

  localparam [RGV_XLEN-1:0] VLENB = RGV_VLEN / 8;

  // VECTOR STATE
  reg                    vill_q;
  reg [VTYPE_BITS_W-1:0] vtype_q;  // vma, vta, vsew, vlmul
  reg [    RGV_VL_W-1:0] vl_q;
  reg [RGV_VSTART_W-1:0] vstart_q;
  reg [  RGV_VXRM_W-1:0] vxrm_q;
  reg                    vxsat_q;

  // CSR ACCESS
  reg [    RGV_XLEN-1:0] csr_old;

  always @(*) begin
    case (csr_num_i)
      RGV_CSR_VSTART: csr_old = {{(RGV_XLEN - RGV_VSTART_W) {1'b0}}, vstart_q};
      RGV_CSR_VXSAT: csr_old = {{(RGV_XLEN - 1) {1'b0}}, vxsat_q};
      RGV_CSR_VXRM: csr_old = {{(RGV_XLEN - 2) {1'b0}}, vxrm_q};
      RGV_CSR_VCSR: csr_old = {{(RGV_XLEN - 3) {1'b0}}, vxrm_q, vxsat_q};
      RGV_CSR_VL: csr_old = {{(RGV_XLEN - RGV_VL_W) {1'b0}}, vl_q};
      RGV_CSR_VTYPE: csr_old = {vill_q, 23'd0, vtype_q};
      RGV_CSR_VLENB: csr_old = VLENB;
      default: csr_old = {RGV_XLEN{1'b0}};
    endcase
  end

  wire [RGV_VSTART_W-1:0] csr_cur = csr_old[RGV_VSTART_W-1:0];
  wire [RGV_VSTART_W-1:0] csr_new = (csr_func_i == 2'b01) ? csr_src_i :
                                    (csr_func_i == 2'b10) ? (csr_cur | csr_src_i) : (csr_cur & ~csr_src_i);
  wire csr_we_vstart = csr_we_i && (csr_num_i == RGV_CSR_VSTART);
  wire csr_we_vxsat = csr_we_i && ((csr_num_i == RGV_CSR_VXSAT) || (csr_num_i == RGV_CSR_VCSR));
  wire csr_we_vxrm = csr_we_i && ((csr_num_i == RGV_CSR_VXRM) || (csr_num_i == RGV_CSR_VCSR));
  wire [RGV_VXRM_W-1:0] csr_vxrm = (csr_num_i == RGV_CSR_VCSR) ? csr_new[2:1] : csr_new[1:0];

  // STATE UPDATE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vill_q  <= 1'b1;
      vtype_q <= {VTYPE_BITS_W{1'b0}};
      vl_q    <= {RGV_VL_W{1'b0}};
    end else if (cmt_trap_i) begin
      vill_q  <= cmt_trap_vtype_i[VTYPE_BITS_W];
      vtype_q <= cmt_trap_vtype_i[VTYPE_BITS_W-1:0];
      vl_q    <= cmt_trap_vl_i;
    end else if (vset_we_i) begin
      vill_q  <= vset_vill_i;
      vtype_q <= vset_vtype_i;
      vl_q    <= vset_vl_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vstart_q <= {RGV_VSTART_W{1'b0}};
    end else if (cmt_trap_i) begin
      vstart_q <= cmt_trap_vstart_i;
    end else if (csr_we_vstart) begin
      vstart_q <= csr_new;
    end else if (vector_done_i) begin
      vstart_q <= {RGV_VSTART_W{1'b0}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vxrm_q  <= RGV_VXRM_RNU;
      vxsat_q <= 1'b0;
    end else begin
      if (csr_we_vxrm) begin
        vxrm_q <= csr_vxrm;
      end
      if (csr_we_vxsat) begin
        vxsat_q <= csr_new[0];
      end else if (cmt_valid_i && cmt_vxsat_i) begin
        vxsat_q <= 1'b1;
      end
    end
  end

  assign vill_o = vill_q;
  assign vtype_o = vtype_q;
  assign vl_o = vl_q;
  assign vstart_o = vstart_q;
  assign vxrm_o = vxrm_q;
  assign csr_old_o = csr_old;
  assign vstart_write_o = csr_we_vstart;
  assign vxrm_write_o = csr_we_vxrm;

endmodule
