rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
rtl/nv_pipeline_pkg.sv
rtl/nv_pipeline_s2.sv
rtl/nv_pipeline_s3.sv
rtl/nv_pipeline.sv
dv/unit/pipeline/pipeline_model_pkg.sv
dv/unit/pipeline/tb_pipeline.sv
