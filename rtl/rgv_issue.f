+incdir+.
rgv_issue_pre.v
rgv_iq.v
rgv_issue_dec.v
rgv_issue_clr.v
rgv_issue_hazard.v
rgv_issue_csr.v
rgv_issue.v
