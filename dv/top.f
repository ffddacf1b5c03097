dv/nv_tb_pkg.sv
dv/nv_tb_corner.sv
dv/nv_tb_model.sv
dv/nv_tb_axil.sv
dv/nv_tb_host.sv
dv/nv_tb_link.sv
dv/nv_tb_tests.sv
dv/nv_tb_directed.sv
dv/nv_tb_errors.sv
dv/nv_tb_recovery.sv
dv/nv_tb_scale.sv
dv/nv_tb_rx_rate.sv
dv/nv_tb_hot.sv
dv/nv_tb_completions.sv
dv/nv_tb_confirm.sv
dv/nv_tb_reset_pause.sv
dv/nv_tb_first_read.sv
dv/nv_tb_open_hold.sv
dv/nv_tb_resend_hold.sv
dv/nv_tb_axi_mem.sv
dv/tb_top.sv
dv/nv_tb_cover.sv
