[tasks]
append64 small
ring64 small
stage64 small

[options]
mode bmc
append64: depth 24
ring64: depth 15
stage64: depth 19

[engines]
append64: abc bmc3
ring64: abc bmc3
stage64: smtbmc bitwuzla

[script]
# Every task proves a copy of the package whose rings are 64 bytes, so that a
# ring fills and wraps within the depth. Nothing else changes.
! sed -e 's/\(GY_RING_BYTES *= *\)4096;/\164;/' gy_pkg.sv > gy_pkg_proof.sv
! grep -q 'GY_RING_BYTES *= *64;' gy_pkg_proof.sv
append64: read_slang -D FORMAL -D RTX_NO_STAGE -U SYNTHESIS --top gy_rtx_formal gy_pkg_proof.sv gy_txspec_pkg.sv gy_fifo.sv gy_ram_1p.sv gy_ram_1r1w.sv gy_rtx_merge.sv gy_rtx_stage.sv gy_rtx.sv gy_txspec_append.sv gy_rtx_chk.sv gy_rtx_formal.sv
ring64: read_slang -D FORMAL -D RTX_NO_STAGE -D RTX_RING_FLOPS -U SYNTHESIS --top gy_rtx_formal gy_pkg_proof.sv gy_txspec_pkg.sv gy_fifo.sv gy_ram_1p.sv gy_ram_1r1w.sv gy_rtx_merge.sv gy_rtx_stage.sv gy_rtx.sv gy_txspec_append.sv gy_rtx_chk.sv gy_rtx_formal.sv
stage64: read_slang -D FORMAL -D RTX_RING_FLOPS -D RTX_PRELOAD -U SYNTHESIS --top gy_rtx_formal gy_pkg_proof.sv gy_txspec_pkg.sv gy_fifo.sv gy_ram_1p.sv gy_ram_1r1w.sv gy_rtx_merge.sv gy_rtx_stage.sv gy_rtx.sv gy_txspec_append.sv gy_rtx_chk.sv gy_rtx_formal.sv
prep -top gy_rtx_formal

# The read-back task starts from preloaded rings, so the harness checks the
# staged reads against its own shadow in place of the checker's f_ring_read
stage64: chformal -remove n:*f_ring_read

[files]
../../../rtl/gy_pkg.sv
../../../rtl/gy_txspec_pkg.sv
../../../rtl/gy_fifo.sv
../../../rtl/gy_ram_1p.sv
../../../rtl/gy_ram_1r1w.sv
../../../rtl/gy_rtx_merge.sv
../../../rtl/gy_rtx_stage.sv
../../../rtl/gy_rtx.sv
../../../rtl/gy_txspec_append.sv
../../../rtl/chk/gy_rtx_chk.sv
gy_rtx_formal.sv
