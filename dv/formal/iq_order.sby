[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . rgv_issue_pre.v rgv_iq.v rgv_iq_order_fv.sv --top rgv_iq_order_fv
prep -flatten -top rgv_iq_order_fv

[files]
../../rtl/rgv_iq.v
../../rtl/rgv_issue_pre.v
../../rtl/rgv_defines.vh
../../rtl/rgv_widths.vh
rgv_iq_order_fv.sv
