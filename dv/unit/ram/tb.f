rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
dv/unit/ram/tb_ram_shape.sv
dv/unit/ram/tb_ram.sv
