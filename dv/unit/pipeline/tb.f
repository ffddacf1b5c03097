rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_pipeline_pkg.sv
rtl/nv_pipeline_s2.sv
rtl/nv_pipeline_s3.sv
rtl/nv_pipeline_cq.sv
rtl/nv_pipeline.sv
dv/unit/pipeline/pipeline_model_pkg.sv
dv/unit/pipeline/tb_pipeline.sv
