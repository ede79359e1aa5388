// Store buffer: eight SECDED entries in voted states, forwarding lookup, scrub and in-order release.
module rgv_lks_stb (
    clk_i,
    rst_ni,
    axi_st_valid_i,
    axi_st_waddr_i,
    axi_st_be_i,
    axi_st_data_i,
    axi_st_parity_i,
    parity_err_o,
    cmp_data_ev_i,
    cmp_data_we_i,
    cmp_retire_ev_i,
    cmp_rt_store_i,
    order_err_o,
    rec_src_any_i,
    rec_run_i,
    rec_stop_i,
    rec_fatal_i,
    empty_o,
    full_o,
    used_o,
    busy_o,
    ue_o,
    corrected_o,
    axi_lu_valid_i,
    axi_lu_waddr_i,
    axi_lu_be_i,
    axi_lu_older_i,
    lu_valid_o,
    lu_kind_o,
    lu_data_o,
    lu_hits_o,
    wr_valid_o,
    wr_waddr_o,
    wr_be_o,
    wr_data_o,
    axi_wr_take_i,
    axi_b_valid_i,
    b_addr_o
);

  `include "rgv_lks_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // store accepted on the data port
  input wire axi_st_valid_i;
  input wire [LKS_WADDR_W-1:0] axi_st_waddr_i;
  input wire [LKS_BE_W-1:0] axi_st_be_i;
  input wire [LKS_XLEN-1:0] axi_st_data_i;
  input wire axi_st_parity_i;  // even parity over word address, byte enables and data
  output wire parity_err_o;

  // compare events
  input wire cmp_data_ev_i;
  input wire cmp_data_we_i;
  input wire cmp_retire_ev_i;
  input wire cmp_rt_store_i;
  output wire order_err_o;

  // recovery
  input wire rec_src_any_i;
  input wire rec_run_i;
  input wire rec_stop_i;
  input wire rec_fatal_i;

  // status
  output wire empty_o;
  output wire full_o;
  output wire [LKS_STB_CNT_W-1:0] used_o;
  output wire [LKS_STB_DEPTH-1:0] busy_o;  // entries not free
  output wire ue_o;
  output wire corrected_o;

  // lookup beside the read on AR, result in the next cycle
  input wire axi_lu_valid_i;
  input wire [LKS_WADDR_W-1:0] axi_lu_waddr_i;
  input wire [LKS_BE_W-1:0] axi_lu_be_i;
  input wire [LKS_STB_DEPTH-1:0] axi_lu_older_i;  // entries allocated before the read
  output wire lu_valid_o;
  output wire [LKS_LOOKUP_W-1:0] lu_kind_o;
  output wire [LKS_XLEN-1:0] lu_data_o;
  output wire [LKS_STB_DEPTH-1:0] lu_hits_o;

  // oldest committed entry, corrected
  output wire wr_valid_o;
  output wire [LKS_WADDR_W-1:0] wr_waddr_o;
  output wire [LKS_BE_W-1:0] wr_be_o;
  output wire [LKS_XLEN-1:0] wr_data_o;
  input wire axi_wr_take_i;

  // write response
  input wire axi_b_valid_i;
  output wire [LKS_XLEN-1:0] b_addr_o;

endmodule
