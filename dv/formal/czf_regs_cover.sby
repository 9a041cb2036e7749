[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -G PROOF="cover" --top czf_regs_fv czf_pkg.sv czf_ram_pkg.sv czf_jobq_if.sv czf_desc_if.sv czf_tmap_if.sv czf_seqctl_if.sv czf_seltab_if.sv czf_ram_1p.sv czf_ram_1r1w.sv czf_regs_tables.sv czf_regs_sel.sv czf_regs_jobs.sv czf_regs.sv czf_fifo_ref.sv czf_regs_fv.sv
prep -top czf_regs_fv
memory_map

[files]
rtl/czf_pkg.sv
rtl/ram/czf_ram_pkg.sv
rtl/if/czf_jobq_if.sv
rtl/if/czf_desc_if.sv
rtl/if/czf_tmap_if.sv
rtl/if/czf_seqctl_if.sv
rtl/if/czf_seltab_if.sv
dv/formal/stub/czf_ram_1p.sv
dv/formal/stub/czf_ram_1r1w.sv
rtl/czf_regs_tables.sv
rtl/czf_regs_sel.sv
rtl/czf_regs_jobs.sv
rtl/czf_regs.sv
dv/formal/czf_fifo_ref.sv
dv/formal/czf_regs_fv.sv
