+incdir+.
-F rgv_issue.f
-F rgv_vrf.f
-F rgv_sb.f
-F rgv_alu.f
-F rgv_mul.f
-F rgv_rdp.f
-F rgv_cmt.f
rgv_top.v
