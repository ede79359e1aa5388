+incdir+.
-F rgv_secded.f
rgv_vrf_lane.v
rgv_vrf_wport.v
rgv_vrf_resv.v
rgv_vrf_grant.v
rgv_vrf_arb.v
rgv_vrf.v
