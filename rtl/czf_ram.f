rtl/ram/czf_ram_pkg.sv
rtl/ram/czf_ram_1p_macro.sv
rtl/ram/czf_ram_1p.sv
rtl/ram/czf_ram_1r1w.sv
