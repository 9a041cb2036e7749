dv/common/czf_tb_clock_reset.sv
dv/tb/czf_tb_pkg.sv
dv/tb/czf_tb_port_chk.sv
dv/tb/czf_tb_apb_fw.sv
dv/tb/czf_tb_axi_mem.sv
dv/tb/czf_tb_mac.sv
dv/tb/czf_tb_ifft_sink.sv
dv/tb/czf_tb.sv
