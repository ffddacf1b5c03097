-f rtl/nv_toe.f
rtl/nv_toe_layout.sv
rtl/nv_pkt_gen_layout.sv
rtl/nv_pipeline_layout.sv
rtl/nv_event_buffer_layout.sv
rtl/nv_scheduler_layout.sv
rtl/nv_timer_layout.sv
rtl/nv_rx_parser_layout.sv
rtl/nv_rx_placement_layout.sv
rtl/nv_host_if_layout.sv
