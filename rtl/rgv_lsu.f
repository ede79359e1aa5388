+incdir+.
rgv_lsu_agen.v
rgv_lsu_ld.v
rgv_lsu_st.v
rgv_lsu_seq.v
rgv_lsu_tail.v
rgv_lsu_overlap.v
rgv_lsu_axi.v
rgv_lsu_ctl.v
rgv_lsu.v
