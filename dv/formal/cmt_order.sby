[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -I . rgv_undo.v rgv_cmt.v rgv_cmt_order_fv.sv --top rgv_cmt_order_fv
prep -flatten -top rgv_cmt_order_fv

[files]
../../rtl/rgv_cmt.v
../../rtl/rgv_undo.v
../../rtl/rgv_defines.vh
../../rtl/rgv_widths.vh
rgv_cmt_order_fv.sv
