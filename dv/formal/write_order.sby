[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . rgv_sb.v rgv_sb_copy.v rgv_vrf_resv.v rgv_vrf_grant.v rgv_vrf_arb.v rgv_chain_fv.sv --top rgv_chain_fv -G ORDER=1
prep -flatten -top rgv_chain_fv
prove: techmap
prove: opt -fast
prove: setundef -zero

[files]
../../rtl/rgv_sb.v
../../rtl/rgv_sb_copy.v
../../rtl/rgv_vrf_arb.v
../../rtl/rgv_vrf_grant.v
../../rtl/rgv_vrf_resv.v
../../rtl/rgv_defines.vh
rgv_chain_fv.sv
