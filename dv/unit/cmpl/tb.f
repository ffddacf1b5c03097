rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_axi_mux.sv
rtl/nv_host_cmpl_pkg.sv
rtl/nv_host_cmpl_ring.sv
rtl/nv_host_cmpl_entry.sv
rtl/nv_host_cmpl_write.sv
rtl/nv_host_cmpl.sv
dv/unit/cmpl/tb_host_cmpl.sv
dv/unit/cmpl/tb_axi_mux.sv
