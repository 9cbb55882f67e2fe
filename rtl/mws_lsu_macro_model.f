rtl/lsu/ram/fakeram7_256x32.sv
