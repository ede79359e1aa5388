# A caller that defines these two procedures first, such as the layout's sign-off report, keeps its own.
if {[info commands stage_report] eq ""} {
  # Worst path into the registers of each pipeline stage and unit
  proc stage_report {name pattern} {
    puts "== stage $name"
    set cells [get_cells -quiet $pattern]
    if {[llength $cells] == 0} {
      puts "no registers match $pattern"
      return
    }
    report_checks -to $cells -format end -group_path_count 1
  }

  # Worst path between two groups of registers
  proc path_report {name from to} {
    puts "== stage $name"
    set starts [get_cells -quiet $from]
    set ends [get_cells -quiet $to]
    if {[llength $starts] == 0 || [llength $ends] == 0} {
      puts "no registers match $from or $to"
      return
    }
    report_checks -from $starts -to $ends -format end -group_path_count 1
  }
}

stage_report "core resets" u_rstdly.*
stage_report "delay to the shadow" u_delay_in.*
stage_report "delay to the compare" u_delay_out.*
stage_report "compare inputs" u_cmp.cmp_main_*
stage_report "compare shadow side" u_cmp.cmp_shadow_*
path_report "compare to result" {u_cmp.cmp_main_* u_cmp.cmp_shadow_*} u_cmp.*
stage_report "golden words" u_ckpt.g_word*
path_report "event to golden words" u_cmp.* u_ckpt.g_word*
path_report "store order to golden words" u_stb.* u_ckpt.g_word*
stage_report "minstret held count" u_ckpt.u_pend.*
stage_report "golden scrub" u_ckpt.ckpt_scrub_*
stage_report "restore read" u_ckpt.ckpt_rd_*
stage_report "recovery state" u_rec.u_state.*
path_report "rollback sources to recovery" {u_cmp.* u_stb.* u_axi.* u_regs.*} u_rec.u_state.*
stage_report "interrupt lines" u_rec.rec_irq_*
stage_report "store buffer" u_stb.*
stage_report "AXI manager" u_axi.*
stage_report "registers" u_regs.*
