gy_fakeregfile_model.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
gy_pkg.sv
gy_frame_pkg.sv
gy_ram_1r1w.sv
gy_fifo.sv
gy_frame_pre.sv
gy_frame_chain.sv
gy_frame_rec.sv
gy_frame.sv
gy_frame_chk.sv
fv_frame.sv
