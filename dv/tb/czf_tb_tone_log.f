dv/tb/czf_tb_tone_log.sv
