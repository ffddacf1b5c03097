[tasks]
accounting
entry
order

[options]
accounting: mode prove
accounting: depth 3
entry: mode bmc
entry: depth 12
order: mode bmc
order: depth 12

[engines]
accounting: smtbmc yices
entry: smtbmc yices
order: smtbmc yices

[script]
accounting: read_slang -DSYNTHESIS -DACCOUNTING nv_pkg.sv nv_fifo.sv nv_ram_1r1w.sv nv_event_buffer_free.sv nv_event_buffer_credit.sv nv_event_buffer_lists.sv nv_event_buffer.sv nv_event_buffer_formal.sv --top nv_event_buffer_formal
entry: read_slang -DSYNTHESIS -DENTRY nv_pkg.sv nv_fifo.sv nv_ram_1r1w.sv nv_event_buffer_free.sv nv_event_buffer_credit.sv nv_event_buffer_lists.sv nv_event_buffer.sv nv_event_buffer_formal.sv --top nv_event_buffer_formal
order: read_slang -DSYNTHESIS -DORDER nv_pkg.sv nv_fifo.sv nv_ram_1r1w.sv nv_event_buffer_free.sv nv_event_buffer_credit.sv nv_event_buffer_lists.sv nv_event_buffer.sv nv_event_buffer_formal.sv --top nv_event_buffer_formal
prep -top nv_event_buffer_formal

[files]
../rtl/nv_pkg.sv
../rtl/nv_fifo.sv
../rtl/nv_ram_1r1w.sv
../rtl/nv_event_buffer_free.sv
../rtl/nv_event_buffer_credit.sv
../rtl/nv_event_buffer_lists.sv
../rtl/nv_event_buffer.sv
nv_event_buffer_formal.sv
