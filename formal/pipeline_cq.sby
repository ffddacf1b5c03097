[tasks]
safety
liveness
bmc
liveness_bmc
cover

[options]
safety: mode prove
liveness: mode prove
bmc: mode bmc
bmc: depth 9
liveness_bmc: mode bmc
liveness_bmc: depth 18
cover: mode cover
cover: depth 16

[engines]
safety: abc pdr
liveness: abc pdr
bmc: abc bmc3
liveness_bmc: abc bmc3
cover: smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -G DEPTH=2 -G NUM_QP=2 nv_pkg.sv nv_pipeline_cq.sv nv_pipeline_cq_formal.sv --top nv_pipeline_cq_formal
liveness: read_slang -DSYNTHESIS -DLIVENESS -G DEPTH=2 -G NUM_QP=2 nv_pkg.sv nv_pipeline_cq.sv nv_pipeline_cq_formal.sv --top nv_pipeline_cq_formal
bmc: read_slang -DSYNTHESIS -G DEPTH=4 -G NUM_QP=3 nv_pkg.sv nv_pipeline_cq.sv nv_pipeline_cq_formal.sv --top nv_pipeline_cq_formal
liveness_bmc: read_slang -DSYNTHESIS -DLIVENESS -G DEPTH=4 -G NUM_QP=3 nv_pkg.sv nv_pipeline_cq.sv nv_pipeline_cq_formal.sv --top nv_pipeline_cq_formal
cover: read_slang -DSYNTHESIS -DCOVER -G DEPTH=4 -G NUM_QP=3 nv_pkg.sv nv_pipeline_cq.sv nv_pipeline_cq_formal.sv --top nv_pipeline_cq_formal
prep -top nv_pipeline_cq_formal

[files]
../rtl/nv_pkg.sv
../rtl/nv_pipeline_cq.sv
nv_pipeline_cq_formal.sv
