rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
rtl/nv_ram_queue.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_rx_parser_hdr.sv
rtl/nv_rx_parser_fifo.sv
rtl/nv_rx_parser.sv
dv/unit/parser/tb_rx_parser.sv
