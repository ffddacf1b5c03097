rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
rtl/nv_ram_fifo.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_rx_placement_pkg.sv
rtl/nv_rx_placement_window.sv
rtl/nv_rx_placement_classify.sv
rtl/nv_rx_placement_front.sv
rtl/nv_rx_placement_state.sv
rtl/nv_rx_placement_write.sv
rtl/nv_rx_placement_align.sv
rtl/nv_rx_placement_track.sv
rtl/nv_rx_placement_event.sv
rtl/nv_rx_placement.sv
dv/unit/placement/tb_rx_placement.sv
