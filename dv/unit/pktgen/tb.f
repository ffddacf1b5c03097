rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_pkt_gen_pkg.sv
rtl/nv_pkt_gen_ramq.sv
rtl/nv_pkt_gen_table.sv
rtl/nv_pkt_gen_table_intake.sv
rtl/nv_pkt_gen_table_commit.sv
rtl/nv_pkt_gen_waitq.sv
rtl/nv_pkt_gen_done.sv
rtl/nv_pkt_gen_locate.sv
rtl/nv_pkt_gen_read.sv
rtl/nv_pkt_gen_setup.sv
rtl/nv_pkt_gen_rotate.sv
rtl/nv_pkt_gen_frame.sv
rtl/nv_pkt_gen_out.sv
rtl/nv_pkt_gen_stopq.sv
rtl/nv_pkt_gen.sv
dv/unit/pktgen/tb_pktgen.sv
