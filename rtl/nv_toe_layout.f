-f rtl/nv_toe.f
rtl/nv_toe_layout.sv
