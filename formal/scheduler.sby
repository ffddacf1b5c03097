[tasks]
safety
progress

[options]
safety: mode prove
safety: depth 3
progress: mode prove
progress: depth 3

[engines]
smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -DSAFETY_ONLY nv_pkg.sv nv_fifo.sv nv_ram_1r1w.sv nv_ram_queue.sv nv_scheduler.sv nv_scheduler_formal.sv --top nv_scheduler_formal
progress: read_slang -DSYNTHESIS nv_pkg.sv nv_fifo.sv nv_ram_1r1w.sv nv_ram_queue.sv nv_scheduler.sv nv_scheduler_formal.sv --top nv_scheduler_formal
prep -top nv_scheduler_formal

[files]
../rtl/nv_pkg.sv
../rtl/nv_fifo.sv
../rtl/nv_ram_1r1w.sv
../rtl/nv_ram_queue.sv
../rtl/nv_scheduler.sv
nv_scheduler_formal.sv
