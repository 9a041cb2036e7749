// Selection job control between czf_jobctl and czf_sel.
interface czf_sel_if;
  import czf_pkg::*;

  logic start;  // pulse, a selection job's first pass starts
  sel_job_t job;  // stable from start until done or flush
  logic flush;  // pulse, error or abort

  logic pass_start;  // pulse, one a pass, with the fields below
  logic [CAND_W-1:0] pass_first_cand;
  logic [COUNT8_W-1:0] pass_cands;  // 1..8
  logic [SEL_STREAM_W-1:0] pass_first_stream;  // global stream of the pass's stream 0
  logic pass_stored;  // pulse, rows of group s_last stored

  logic iterate;  // pulse, the last pass has ended
  logic done;  // pulse, result valid until the next start
  logic [COUNT8_W-1:0] chosen_users;
  logic [COUNT8_W-1:0] chosen_streams;
  logic [NUSER-1:0][CAND_W-1:0] order;  // zero past chosen_users
  logic overflow;  // sticky from start

  modport ctl(
      output start,
      output job,
      output flush,
      output pass_start,
      output pass_first_cand,
      output pass_cands,
      output pass_first_stream,
      input pass_stored,
      output iterate,
      input done,
      input chosen_users,
      input chosen_streams,
      input order,
      input overflow
  );

  modport sel(
      input start,
      input job,
      input flush,
      input pass_start,
      input pass_first_cand,
      input pass_cands,
      input pass_first_stream,
      output pass_stored,
      input iterate,
      output done,
      output chosen_users,
      output chosen_streams,
      output order,
      output overflow
  );

  modport mon(
      input start,
      input job,
      input flush,
      input pass_start,
      input pass_first_cand,
      input pass_cands,
      input pass_first_stream,
      input pass_stored,
      input iterate,
      input done,
      input chosen_users,
      input chosen_streams,
      input order,
      input overflow
  );

endinterface
