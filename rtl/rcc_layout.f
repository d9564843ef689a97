-f rtl/rcc.f
rtl/rcc_top_layout.sv
