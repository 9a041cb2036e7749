rtl/czf_pkg.sv
rtl/if/czf_bank_if.sv
rtl/if/czf_tmap_if.sv
rtl/if/czf_seqctl_if.sv
rtl/if/czf_wread_if.sv
rtl/if/czf_wpair_if.sv
rtl/if/czf_tone_if.sv
rtl/czf_seq_txv.sv
rtl/czf_seq_bank.sv
rtl/czf_seq_tone.sv
rtl/czf_seq.sv
dv/formal/czf_seq_bank_ref.sv
rtl/check/czf_check_reset.sv
dv/formal/czf_seq_commit_check.sv
dv/formal/czf_seq_fv.sv
dv/formal/czf_seq_fv_tb.sv
