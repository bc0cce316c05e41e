rtl/gy_pkg.sv
rtl/gy_crc_pkg.sv
rtl/gy_csr_pkg.sv
rtl/gy_frame_pkg.sv
rtl/gy_ordtab_pkg.sv
rtl/gy_session_pkg.sv
rtl/gy_tcprx_pkg.sv
rtl/gy_txspec_pkg.sv
rtl/gy_csr.sv
rtl/gy_csr_cnt.sv
rtl/gy_csr_regs.sv
rtl/gy_csr_rxcap.sv
rtl/gy_csr_rxq.sv
rtl/gy_csr_txq.sv
rtl/gy_fifo.sv
rtl/gy_frame.sv
rtl/gy_frame_chain.sv
rtl/gy_frame_pre.sv
rtl/gy_frame_rec.sv
rtl/gy_mac.sv
rtl/gy_mac_rx.sv
rtl/gy_mac_tx.sv
rtl/gy_ordtab.sv
rtl/gy_ordtab_arm.sv
rtl/gy_ordtab_pipe.sv
rtl/gy_ordtab_disp.sv
rtl/gy_ram_1p.sv
rtl/gy_ram_1r1w.sv
rtl/gy_rst_sync.sv
rtl/gy_rtx.sv
rtl/gy_rtx_merge.sv
rtl/gy_rtx_stage.sv
rtl/gy_rxcam.sv
rtl/gy_rxparse.sv
rtl/gy_rxparse_csum.sv
rtl/gy_rxparse_lane.sv
rtl/gy_rxparse_opt.sv
rtl/gy_session.sv
rtl/gy_session_calc.sv
rtl/gy_session_cmp.sv
rtl/gy_session_ctl.sv
rtl/gy_session_apply.sv
rtl/gy_session_flag.sv
rtl/gy_session_in.sv
rtl/gy_session_timer.sv
rtl/gy_tcprx.sv
rtl/gy_tcprx_ack.sv
rtl/gy_tcprx_lane.sv
rtl/gy_tcprx_ooo.sv
rtl/gy_tcprx_ooo_tags.sv
rtl/gy_tcprx_ooo_runs.sv
rtl/gy_tcprx_ooo_row.sv
rtl/gy_tcprx_ooo_merge.sv
rtl/gy_tcprx_ooo_release.sv
rtl/gy_tcprx_ooo_wr.sv
rtl/gy_tcprx_ooo_drain.sv
rtl/gy_time.sv
rtl/gy_txsched.sv
rtl/gy_txsched_fwd.sv
rtl/gy_txsched_arm.sv
rtl/gy_txsched_port.sv
rtl/gy_txsched_throttle.sv
rtl/gy_txsched_report.sv
rtl/gy_txspec.sv
rtl/gy_txspec_append.sv
rtl/gy_txspec_asm.sv
rtl/gy_txspec_recent.sv
rtl/gy_txspec_order.sv
rtl/gy_txspec_tpl.sv
rtl/gy_toe.sv
