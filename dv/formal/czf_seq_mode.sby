[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G PROOF="mode" --top czf_seq_fv czf_pkg.sv czf_bank_if.sv czf_tmap_if.sv czf_seqctl_if.sv czf_wread_if.sv czf_wpair_if.sv czf_tone_if.sv czf_seq_txv.sv czf_seq_bank.sv czf_seq_tone.sv czf_seq.sv czf_seq_bank_ref.sv czf_seq_fv.sv
prep -top czf_seq_fv
memory_map

[files]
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
dv/formal/czf_seq_fv.sv
