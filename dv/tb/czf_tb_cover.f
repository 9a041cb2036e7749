dv/tb/czf_tb_cover.sv
