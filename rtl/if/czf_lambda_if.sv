// Per-row regularization of the running job, from czf_gram to czf_wprod's residual.
interface czf_lambda_if;
  import czf_pkg::*;

  fp_t  [NSTREAM-1:0] lambda;  // lambda_k of row k
  // Only the bound checkers read valid.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               valid;  // from the header step's last row to the job's last word write
  /* verilator lint_on UNUSEDSIGNAL */

  modport gram(output lambda, output valid);
  modport wprod(input lambda, input valid);
  modport mon(input lambda, input valid);

endinterface
