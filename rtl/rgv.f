+incdir+.
rgv_secded_enc.v
rgv_secded_dec.v
rgv_vrf_lane.v
rgv_vrf_arb.v
rgv_vrf.v
rgv_sb_copy.v
rgv_sb.v
rgv_issue.v
rgv_alu.v
rgv_cmt.v
rgv_top.v
