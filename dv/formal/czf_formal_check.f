dv/formal/czf_seq_bank_ref.sv
dv/formal/czf_fifo_ref.sv
dv/formal/czf_seq_commit_check.sv
dv/formal/czf_regs_queue_check.sv
