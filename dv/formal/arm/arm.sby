[tasks]
bmc
deep

[options]
mode bmc
bmc: depth 64
deep: depth 96

[engines]
abc bmc3

[script]
read_slang -D FORMAL -U SYNTHESIS --top gy_arm_formal gy_pkg.sv gy_txspec_pkg.sv gy_crc_pkg.sv gy_ram_1r1w.sv gy_txspec_recent.sv gy_txsched_fwd.sv gy_txsched_throttle.sv gy_txsched_report.sv gy_txsched_port.sv gy_txsched_arm.sv gy_txsched.sv gy_mac_tx.sv gy_txsched_chk.sv gy_arm_formal.sv
prep -top gy_arm_formal

[files]
../../../rtl/gy_pkg.sv
../../../rtl/gy_txspec_pkg.sv
../../../rtl/gy_crc_pkg.sv
../../../rtl/gy_ram_1r1w.sv
../../../rtl/gy_txspec_recent.sv
../../../rtl/gy_txsched_fwd.sv
../../../rtl/gy_txsched_throttle.sv
../../../rtl/gy_txsched_report.sv
../../../rtl/gy_txsched_port.sv
../../../rtl/gy_txsched_arm.sv
../../../rtl/gy_txsched.sv
../../../rtl/gy_mac_tx.sv
../../../rtl/chk/gy_txsched_chk.sv
gy_arm_formal.sv
