# Worst path into the registers of each pipeline stage and unit
proc stage_report {name pattern} {
  puts "== stage $name"
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    puts "no registers match $pattern"
    return
  }
  report_checks -to $cells -format end -path_count 1
}

stage_report "dispatch (DS)" u_issue.*
stage_report "grant (GR)" u_vrf.u_arb.*
stage_report "read stage (RD)" u_vrf.opd_q*
stage_report "ALU execute (EX)" g_alu*
stage_report "multiply (EX1 to EX3)" u_mul.*
stage_report "reduction and permute" u_rdp.*
stage_report "load-store" u_lsu.*
stage_report "write-back (WB)" u_vrf.g_lane*
stage_report "write ports" u_vrf.g_port*
stage_report "scoreboard" u_sb.*
stage_report "commit" u_cmt.*
