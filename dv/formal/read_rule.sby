[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 7
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I . rgv_sb.v rgv_sb_copy.v rgv_vrf_resv.v rgv_vrf_grant.v rgv_vrf_arb.v rgv_read_rule_fv.sv --top rgv_read_rule_fv
prep -flatten -top rgv_read_rule_fv

[files]
../../rtl/rgv_sb.v
../../rtl/rgv_sb_copy.v
../../rtl/rgv_vrf_arb.v
../../rtl/rgv_vrf_grant.v
../../rtl/rgv_vrf_resv.v
../../rtl/rgv_defines.vh
rgv_read_rule_fv.sv
