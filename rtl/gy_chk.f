rtl/gy_fifo_chk.sv
rtl/gy_ram_1p_chk.sv
rtl/gy_ram_1r1w_chk.sv
rtl/chk/gy_csr_chk.sv
rtl/chk/gy_frame_chk.sv
rtl/chk/gy_mac_chk.sv
rtl/chk/gy_ordtab_chk.sv
rtl/chk/gy_rtx_chk.sv
rtl/chk/gy_rxparse_chk.sv
rtl/chk/gy_session_chk.sv
rtl/chk/gy_tcprx_chk.sv
rtl/chk/gy_tcprx_ooo_chk.sv
rtl/chk/gy_tcprx_ooo_drain_chk.sv
rtl/chk/gy_tcprx_ooo_merge_chk.sv
rtl/chk/gy_time_chk.sv
rtl/chk/gy_txsched_chk.sv
rtl/chk/gy_txsched_report_chk.sv
rtl/chk/gy_txspec_chk.sv
rtl/chk/gy_txspec_recent_chk.sv
rtl/chk/gy_txspec_tpl_chk.sv
