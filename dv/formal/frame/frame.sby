# =============================================================================
# frame.sby : gy_frame proofs at two sessions
# =============================================================================

[tasks]
prove ind
replay ind
records rec
records_deep rec
drain_verdict

[options]
ind: mode prove
ind: depth 4
records: mode bmc
records: depth 9
records_deep: mode bmc
records_deep: depth 12
drain_verdict: mode bmc
drain_verdict: depth 8
multiclock off

[engines]
# The induction runs faster with the state kept as bit-vectors, the
# bounded runs without
ind: smtbmc --stbv bitwuzla
~ind: smtbmc bitwuzla

[script]
# Every task but prove offers any replay number in a LOGIN_ACCEPT. prove
# keeps R = N, so that the CI induction stays within its time, and replay
# proves the same properties with duplicates and R > N.
rec: read_slang -D FORMAL -U SYNTHESIS --top fv_frame -G SESSIONS=2 -G MSG_MAX=12 -f files.f
prove: read_slang -D FORMAL -U SYNTHESIS --top fv_frame -G SESSIONS=2 -G MSG_MAX=12 -G DRAIN_VERDICT=1 -G REPLAY=0 -f files.f
replay: read_slang -D FORMAL -U SYNTHESIS --top fv_frame -G SESSIONS=2 -G MSG_MAX=12 -G DRAIN_VERDICT=1 -f files.f
drain_verdict: read_slang -D FORMAL -U SYNTHESIS --top fv_frame -G SESSIONS=2 -G MSG_MAX=12 -G DRAIN_VERDICT=1 -f files.f
prep -flatten -top fv_frame

# The induction proves the stream, summary and state properties with their
# lemmas. The record runs take those as proved and check the record
# properties to their depth.
ind: chformal -assert -remove n:*f_ses_* n:*f_app_*
rec: chformal -assert -assert2assume n:*f_data_* n:*f_mark* n:*f_summary* n:*f_no_* n:*f_state_* n:*f_close n:*f_lemma_* n:*f_kill_*

[files]
rtl/macro/gy_fakeregfile_model.sv
rtl/macro/fakeregfile_128x64.sv
rtl/macro/fakeregfile_64x64.sv
rtl/macro/fakeregfile_32x46.sv
rtl/gy_pkg.sv
rtl/gy_frame_pkg.sv
rtl/gy_ram_1r1w.sv
rtl/gy_fifo.sv
rtl/gy_frame_pre.sv
rtl/gy_frame_chain.sv
rtl/gy_frame_rec.sv
rtl/gy_frame.sv
rtl/chk/gy_frame_chk.sv
dv/formal/frame/fv_frame.sv
dv/formal/frame/files.f
