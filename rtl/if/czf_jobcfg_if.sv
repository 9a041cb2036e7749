// Running job's configuration and group tokens from czf_jobctl to the sounding units.
interface czf_jobcfg_if;
  import czf_pkg::*;

  // The record goes out whole. Each unit reads its own fields, and the bookkeeping fields (tag,
  // TSF, FFT size, grouping, map slot) are read only from the queue entry in czf_jobctl.
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                  job;  // stable from start until the job's last word or flush
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  start;  // pulse at dispatch, one cycle before job is read
  logic                  flush;  // pulse, every unit drops its in-flight work

  // Group token to czf_unpack, one each P cycles
  logic                  grp_valid;
  logic [   GROUP_W-1:0] grp;
  logic                  grp_first;
  logic                  grp_last;

  // Every user's buffer holds the next group (czf_unpack)
  logic                  grp_data_ready;

  // Header step, once a job before group 0's token
  logic                  hdr_valid;  // pulse, czf_jobctl starts it
  logic                  hdr_done;  // high from the step's end until the next start or flush

  // Sounding status
  logic                  singular;  // pulse, one flagged group (czf_gj)
  logic                  weight_sat_valid;  // pulse per written word (czf_wprod)
  logic [WORD_SAT_W-1:0] weight_sat;  // saturated I or Q values in that word
  logic                  weight_limited;  // that word's group was scaled by the power limits
  // Float overflow seen in the current job, each unit's own sticky flag
  logic                  givens_overflow;
  logic                  gram_overflow;
  logic                  gj_overflow;
  logic                  wprod_overflow;

  modport ctl(
      output job,
      output start,
      output flush,
      output grp_valid,
      output grp,
      output grp_first,
      output grp_last,
      input grp_data_ready,
      output hdr_valid,
      input hdr_done,
      input singular,
      input weight_sat_valid,
      input weight_sat,
      input weight_limited,
      input givens_overflow,
      input gram_overflow,
      input gj_overflow,
      input wprod_overflow
  );

  modport unpack(
      input job,
      input start,
      input flush,
      input grp_valid,
      input grp,
      input grp_first,
      input grp_last,
      output grp_data_ready,
      input hdr_valid,
      output hdr_done
  );

  modport givens(input job, input start, input flush, output givens_overflow);
  modport gram(input job, input start, input flush, output gram_overflow);
  modport rdma(input job, input start, input flush);

  modport gj(input job, input start, input flush, output singular, output gj_overflow);

  modport wprod(
      input job,
      input start,
      input flush,
      output weight_sat_valid,
      output weight_sat,
      output weight_limited,
      output wprod_overflow
  );

endinterface
