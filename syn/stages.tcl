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

stage_report "dispatch (DS)" u_issue.*
path_report "dispatch from the in-flight table" u_issue.u_hazard.* {u_issue.* u_vrf.u_arb.*}
stage_report "issue table fault" u_issue.u_hazard.fault_q*
stage_report "grant (GR)" u_vrf.u_arb.*
path_report "grant from arbiter state" u_vrf.u_arb.* u_vrf.u_arb.*
path_report "grant from scoreboard" u_sb.* u_vrf.u_arb.*
path_report "grant from ROB" u_cmt.* u_vrf.u_arb.*
path_report "grant to units" u_vrf.u_arb.* {g_alu* u_mul.* u_rdp.* u_lsu.*}
path_report "grant from WAR records" {g_alu*.u_alu.u_seq.u_context.u_war.* u_mul.u_seq.u_context.u_war.*} u_vrf.u_arb.*
path_report "WAR records" {g_alu* u_mul.*} {g_alu*.u_alu.u_seq.u_context.u_war.* u_mul.u_seq.u_context.u_war.*}
stage_report "read stage (RD)" u_vrf.opd_q*
stage_report "ALU execute (EX)" g_alu*
stage_report "ALU result (EX to WB)" g_alu*.u_pipe.wb_data_q*
stage_report "multiply (EX1 to EX3)" u_mul.*
stage_report "multiply datapath" u_mul.u_pipe.u_dp.*
stage_report "reduction and permute" u_rdp.*
stage_report "load-store" u_lsu.*
stage_report "write-back (WB)" u_vrf.g_lane*
stage_report "write ports" u_vrf.g_port*
stage_report "scoreboard" u_sb.*
stage_report "commit" u_cmt.*
