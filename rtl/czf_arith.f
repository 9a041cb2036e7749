rtl/czf_pkg.sv
rtl/arith/czf_fp_pkg.sv
rtl/arith/czf_arith_delay.sv
rtl/arith/czf_frecip_seed.sv
rtl/arith/czf_frsqrt_seed.sv
rtl/arith/czf_fadd.sv
rtl/arith/czf_fmul.sv
rtl/arith/czf_frecip.sv
rtl/arith/czf_frsqrt.sv
rtl/arith/czf_cmul.sv
rtl/arith/czf_cscale.sv
rtl/arith/czf_cadd.sv
rtl/arith/czf_fsum8.sv
rtl/arith/czf_cdot8.sv
