rtl/nv_pkg.sv
rtl/nv_regs_pkg.sv
rtl/nv_host_pkg.sv
rtl/nv_host_cmpl_pkg.sv
rtl/nv_host_qp_pkg.sv
rtl/nv_pipeline_pkg.sv
rtl/nv_pkt_gen_pkg.sv
rtl/nv_rx_placement_pkg.sv
rtl/nv_ram_1r1w.sv
syn/models/nv_regfile_model.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
rtl/nv_fifo.sv
rtl/nv_axi_mux.sv
rtl/nv_event_buffer.sv
rtl/nv_event_buffer_credit.sv
rtl/nv_event_buffer_free.sv
rtl/nv_event_buffer_lists.sv
rtl/nv_host_cmpl_ring.sv
rtl/nv_host_cmpl_entry.sv
rtl/nv_host_cmpl_write.sv
rtl/nv_host_cmpl.sv
rtl/nv_host_csr.sv
rtl/nv_host_drain.sv
rtl/nv_host_ev_merge.sv
rtl/nv_host_fetch.sv
rtl/nv_host_if.sv
rtl/nv_host_jobs.sv
rtl/nv_host_qp.sv
rtl/nv_host_qp_arb.sv
rtl/nv_host_qp_decode.sv
rtl/nv_ram_fifo.sv
rtl/nv_ram_queue.sv
rtl/nv_pipeline.sv
rtl/nv_pipeline_cq.sv
rtl/nv_pipeline_s2.sv
rtl/nv_pipeline_s3.sv
rtl/nv_pkt_gen.sv
rtl/nv_pkt_gen_frame.sv
rtl/nv_pkt_gen_out.sv
rtl/nv_pkt_gen_stopq.sv
rtl/nv_pkt_gen_locate.sv
rtl/nv_pkt_gen_ramq.sv
rtl/nv_pkt_gen_read.sv
rtl/nv_pkt_gen_rotate.sv
rtl/nv_pkt_gen_setup.sv
rtl/nv_pkt_gen_table.sv
rtl/nv_pkt_gen_table_intake.sv
rtl/nv_pkt_gen_table_commit.sv
rtl/nv_pkt_gen_waitq.sv
rtl/nv_pkt_gen_done.sv
rtl/nv_rx_parser.sv
rtl/nv_rx_parser_fifo.sv
rtl/nv_rx_parser_hdr.sv
rtl/nv_rx_placement.sv
rtl/nv_rx_placement_align.sv
rtl/nv_rx_placement_classify.sv
rtl/nv_rx_placement_event.sv
rtl/nv_rx_placement_front.sv
rtl/nv_rx_placement_state.sv
rtl/nv_rx_placement_track.sv
rtl/nv_rx_placement_window.sv
rtl/nv_rx_placement_write.sv
rtl/nv_scheduler.sv
rtl/nv_timer.sv
rtl/nv_timer_lists.sv
rtl/nv_timer_ram.sv
rtl/nv_toe_top.sv
