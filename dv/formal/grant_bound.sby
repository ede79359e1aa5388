[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . rgv_vrf_resv.v rgv_vrf_grant.v rgv_vrf_arb.v rgv_grant_bound_fv.sv --top rgv_grant_bound_fv
prep -flatten -top rgv_grant_bound_fv
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/rgv_vrf_arb.v
../../rtl/rgv_vrf_grant.v
../../rtl/rgv_vrf_resv.v
../../rtl/rgv_defines.vh
../../rtl/rgv_widths.vh
rgv_grant_bound_fv.sv
