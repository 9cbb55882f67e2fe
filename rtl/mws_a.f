-f rtl/mws_rtl.f
rtl/top/mws_top_a.sv
