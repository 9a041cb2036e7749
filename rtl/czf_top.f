rtl/czf_pkg.sv
rtl/arith/czf_fp_pkg.sv
rtl/ram/czf_ram_pkg.sv
rtl/czf_givens_pkg.sv
rtl/if/czf_jobq_if.sv
rtl/if/czf_jobcfg_if.sv
rtl/if/czf_rd_if.sv
rtl/if/czf_report_if.sv
rtl/if/czf_desc_if.sv
rtl/if/czf_angle_if.sv
rtl/if/czf_vcol_if.sv
rtl/if/czf_gmat_if.sv
rtl/if/czf_hrow_if.sv
rtl/if/czf_ginv_if.sv
rtl/if/czf_snr_if.sv
rtl/if/czf_lambda_if.sv
rtl/if/czf_wwrite_if.sv
rtl/if/czf_bank_if.sv
rtl/if/czf_tmap_if.sv
rtl/if/czf_seqctl_if.sv
rtl/if/czf_wread_if.sv
rtl/if/czf_wpair_if.sv
rtl/if/czf_tone_if.sv
rtl/if/czf_seltab_if.sv
rtl/if/czf_sel_if.sv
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
rtl/ram/czf_ram_1p_macro.sv
rtl/ram/czf_ram_1p.sv
rtl/ram/czf_ram_1r1w.sv
rtl/czf_regs_jobs.sv
rtl/czf_regs_tables.sv
rtl/czf_regs_sel.sv
rtl/czf_regs.sv
rtl/czf_jobctl_sel.sv
rtl/czf_jobctl.sv
rtl/czf_rdma_plan.sv
rtl/czf_rdma_issue.sv
rtl/czf_rdma.sv
rtl/czf_unpack_field.sv
rtl/czf_unpack.sv
rtl/czf_sincos_rom.sv
rtl/czf_snr_rom.sv
rtl/czf_givens_sincos.sv
rtl/czf_givens_pe.sv
rtl/czf_givens_rotor.sv
rtl/czf_givens_collect.sv
rtl/czf_givens.sv
rtl/czf_gram_lambda.sv
rtl/czf_gram.sv
rtl/czf_snr_pow_rom.sv
rtl/czf_sel_load.sv
rtl/czf_sel_dot.sv
rtl/czf_sel_update.sv
rtl/czf_sel_energy.sv
rtl/czf_sel_rows.sv
rtl/czf_sel_metric.sv
rtl/czf_sel_ctl.sv
rtl/czf_sel.sv
rtl/czf_gj_pe.sv
rtl/czf_gj_pivot.sv
rtl/czf_gj_load.sv
rtl/czf_gj_drain.sv
rtl/czf_gj_array.sv
rtl/czf_gj.sv
rtl/czf_wprod_store.sv
rtl/czf_wprod_collect.sv
rtl/czf_wprod_transpose.sv
rtl/czf_wprod_wrows.sv
rtl/czf_wprod_w.sv
rtl/czf_wprod_resid.sv
rtl/czf_wprod_fix.sv
rtl/czf_wprod_norm.sv
rtl/czf_wprod_limit.sv
rtl/czf_wprod_out.sv
rtl/czf_wprod_ctl.sv
rtl/czf_wprod.sv
rtl/czf_wmem.sv
rtl/czf_winterp_half.sv
rtl/czf_winterp.sv
rtl/czf_seq_txv.sv
rtl/czf_seq_bank.sv
rtl/czf_seq_tone.sv
rtl/czf_seq.sv
rtl/czf_tone_half.sv
rtl/czf_tone.sv
rtl/czf_top.sv
