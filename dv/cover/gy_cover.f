dv/cover/gy_cover_scope.vlt
dv/cover/gy_cover_exclude.vlt
-v dv/cover/gy_mac_cov.sv
-v dv/cover/gy_frame_cov.sv
-v dv/cover/gy_tcprx_cov.sv
-v dv/cover/gy_tcprx_ooo_cov.sv
-v dv/cover/gy_session_cov.sv
-v dv/cover/gy_txsched_cov.sv
-v dv/cover/gy_ordtab_cov.sv
-v dv/cover/gy_toe_cov.sv
