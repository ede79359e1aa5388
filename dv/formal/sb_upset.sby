[tasks]
single
double

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
single: read_slang -I . rgv_sb.v rgv_sb_copy.v rgv_sb_upset_fv.sv --top rgv_sb_upset_fv -G DOUBLE=0
double: read_slang -I . rgv_sb.v rgv_sb_copy.v rgv_sb_upset_fv.sv --top rgv_sb_upset_fv -G DOUBLE=1
prep -flatten -top rgv_sb_upset_fv
abstract -state -enable upset_en_0 w:dut.g_copy?0?.u_copy.entry_q
abstract -state -enable upset_en_1 w:dut.g_copy?1?.u_copy.entry_q
abstract -state -enable upset_en_2 w:dut.g_copy?2?.u_copy.entry_q

[files]
../../rtl/rgv_sb.v
../../rtl/rgv_sb_copy.v
../../rtl/rgv_defines.vh
../../rtl/rgv_widths.vh
rgv_sb_upset_fv.sv
