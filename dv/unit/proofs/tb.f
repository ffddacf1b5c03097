rtl/nv_pkg.sv
rtl/nv_fifo.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_ram_queue.sv
rtl/nv_scheduler.sv
rtl/nv_event_buffer_free.sv
rtl/nv_event_buffer_credit.sv
rtl/nv_event_buffer_lists.sv
rtl/nv_event_buffer.sv
formal/nv_scheduler_formal.sv
formal/nv_event_buffer_formal.sv
dv/unit/proofs/tb_scheduler_proof.sv
dv/unit/proofs/tb_event_buffer_proof.sv
