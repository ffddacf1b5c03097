rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_regs_pkg.sv
rtl/nv_host_pkg.sv
rtl/nv_host_qp_pkg.sv
rtl/nv_ram_fifo.sv
rtl/nv_host_csr.sv
rtl/nv_host_qp.sv
rtl/nv_host_qp_arb.sv
rtl/nv_host_qp_decode.sv
rtl/nv_host_fetch.sv
rtl/nv_host_jobs.sv
rtl/nv_host_drain.sv
rtl/nv_host_ev_merge.sv
rtl/nv_axi_mux.sv
rtl/nv_host_cmpl_pkg.sv
rtl/nv_host_cmpl_ring.sv
rtl/nv_host_cmpl_entry.sv
rtl/nv_host_cmpl_write.sv
rtl/nv_host_cmpl.sv
rtl/nv_host_if.sv
dv/unit/host/tb_host_mem.sv
dv/unit/host/tb_host.sv
