-f rtl/czf_arith.f
-f rtl/czf_ram.f
-f rtl/czf_ram_models.f
rtl/if/czf_jobcfg_if.sv
rtl/if/czf_angle_if.sv
rtl/if/czf_vcol_if.sv
rtl/czf_givens_pkg.sv
rtl/czf_sincos_rom.sv
rtl/czf_givens_sincos.sv
rtl/czf_givens_rotor.sv
rtl/czf_givens_pe.sv
rtl/czf_givens_collect.sv
rtl/czf_givens.sv
rtl/check/czf_check_reset.sv
rtl/check/czf_givens_check.sv
dv/unit/givens/czf_givens_tb.sv
