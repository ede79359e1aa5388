+incdir+.
rgv_issue_pre.v
rgv_iq.v
rgv_issue_dec.v
rgv_issue_clr.v
rgv_issue_hazard.v
rgv_issue_csr.v
rgv_issue.v
rgv_secded_enc.v
rgv_secded_dec.v
rgv_vrf_lane.v
rgv_vrf_wport.v
rgv_vrf_resv.v
rgv_vrf_grant.v
rgv_vrf_arb.v
rgv_vrf.v
rgv_sb_copy.v
rgv_sb.v
rgv_stop.v
rgv_war.v
rgv_context.v
rgv_alu_seq.v
rgv_alu_add.v
rgv_alu_dp.v
rgv_alu_uop.v
rgv_alu_stage.v
rgv_alu_req.v
rgv_alu_pipe.v
rgv_alu.v
rgv_mul_dp.v
rgv_mul_req.v
rgv_mul_stage.v
rgv_mul_pipe.v
rgv_mul_seq.v
rgv_mul.v
rgv_rdp_dp.v
rgv_rdp_pipe.v
rgv_rdp.v
rgv_lsu_agen.v
rgv_lsu_ld.v
rgv_lsu_st.v
rgv_lsu_seq.v
rgv_lsu_tail.v
rgv_lsu_overlap.v
rgv_lsu_axi.v
rgv_lsu_ctl.v
rgv_lsu.v
rgv_undo.v
rgv_cmt.v
rgv_top.v
