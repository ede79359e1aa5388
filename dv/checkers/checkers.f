rgv_chk_pkg.sv
rgv_issue_chk.sv
rgv_hazard_chk.sv
rgv_stage_chk.sv
rgv_iq_chk.sv
rgv_vrf_chk.sv
rgv_copies_chk.sv
rgv_sb_chk.sv
rgv_unit_chk.sv
rgv_war_chk.sv
rgv_ctx_chk.sv
rgv_alu_chk.sv
rgv_mul_chk.sv
rgv_rdp_chk.sv
rgv_lsu_chk.sv
rgv_cmt_chk.sv
rgv_top_chk.sv
rgv_read_chk.sv
rgv_order_chk.sv
