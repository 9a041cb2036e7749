rtl/check/czf_check_reset.sv
rtl/check/czf_ram_1p_check.sv
rtl/check/czf_ram_1r1w_check.sv
rtl/check/czf_ram_bind.sv
rtl/check/czf_regs_check.sv
rtl/check/czf_regs_sel_check.sv
rtl/check/czf_jobctl_check.sv
rtl/check/czf_rdma_check.sv
rtl/check/czf_unpack_check.sv
rtl/check/czf_givens_check.sv
rtl/check/czf_gram_check.sv
rtl/check/czf_sel_check.sv
rtl/check/czf_gj_check.sv
rtl/check/czf_wprod_check.sv
rtl/check/czf_wmem_check.sv
rtl/check/czf_wmem_flush_feed.sv
rtl/check/czf_winterp_check.sv
rtl/check/czf_seq_check.sv
rtl/check/czf_tone_check.sv
