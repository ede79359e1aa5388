rgv_top_cov.sv
