// The two weight words of a tone and its fraction, from czf_wmem and czf_seq into czf_winterp.
interface czf_wpair_if;
  import czf_pkg::*;

  localparam int INTERP_LAT = 1;  // pair to czf_tone_if.weights
  localparam int ALPHA_LEAD = 1;  // alpha ahead of the pair of its tone

  // From czf_seq. Only the bound checker of czf_winterp reads valid.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [ALPHA_W-1:0] alpha;  // 0 on the last group and on zeroed tones

  // From czf_wmem
  wword_t               w0;  // group g
  wword_t               w1;  // group g + 1, or group g again when alpha is 0

  modport seq(output valid, output alpha);
  modport wmem(output w0, output w1);
  modport winterp(input valid, input alpha, input w0, input w1);

endinterface
