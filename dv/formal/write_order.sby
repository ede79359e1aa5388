[options]
aigsmt none
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -I . rgv_sb.v rgv_sb_copy.v rgv_vrf_resv.v rgv_vrf_grant.v rgv_vrf_arb.v rgv_chain_fv.sv --top rgv_chain_fv -G CHECK=1
prep -flatten -top rgv_chain_fv
techmap
opt -fast
setundef -zero

[files]
../../rtl/rgv_sb.v
../../rtl/rgv_sb_copy.v
../../rtl/rgv_vrf_arb.v
../../rtl/rgv_vrf_grant.v
../../rtl/rgv_vrf_resv.v
../../rtl/rgv_defines.vh
../../rtl/rgv_widths.vh
rgv_chain_fv.sv
