rtl/czf_pkg.sv
rtl/ram/czf_ram_pkg.sv
rtl/if/czf_jobq_if.sv
rtl/if/czf_desc_if.sv
rtl/if/czf_tmap_if.sv
rtl/if/czf_seqctl_if.sv
rtl/if/czf_seltab_if.sv
rtl/ram/czf_ram_1p_macro.sv
rtl/ram/czf_ram_1p.sv
rtl/ram/czf_ram_1r1w.sv
rtl/czf_regs_tables.sv
rtl/czf_regs_sel.sv
rtl/czf_regs_jobs.sv
rtl/czf_regs.sv
dv/formal/czf_fifo_ref.sv
rtl/check/czf_check_reset.sv
dv/formal/czf_regs_queue_check.sv
dv/formal/czf_regs_fv.sv
dv/formal/czf_regs_fv_tb.sv
