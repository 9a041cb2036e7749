// Writes the job's flush of czf_top into the checker of its weight memory.
module czf_wmem_flush_feed (
    input logic flush
);

  // An always_comb here and the initial value in the checker count as two writers in Verilator,
  // so the flush is copied on each change instead.
  always @(flush) u_wmem.u_wmem_check.job_flush = flush;

endmodule

bind czf_top czf_wmem_flush_feed u_wmem_flush_feed (.flush(jobcfg.flush));
