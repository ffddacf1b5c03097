rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_timer_ram.sv
rtl/nv_timer_lists.sv
rtl/nv_timer.sv
dv/unit/timer/tb_timer.sv
