// SNR codes of the header step, one user a cycle, from czf_unpack to czf_gram.
interface czf_snr_if;
  import czf_pkg::*;

  logic                                valid;
  logic [STREAM_W-1:0]                 row;  // row k of the user's first stream
  logic [         2:0]                 count;  // the user's streams, 1..4
  logic [  MAX_NC-1:0][SNR_CODE_W-1:0] code;  // code of each stream, rows row to row+count-1
  // Only the bound checkers read last, because czf_gram's walk ends at row K-1.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                last;  // last user of the job
  /* verilator lint_on UNUSEDSIGNAL */

  modport unpack(output valid, output row, output count, output code, output last);
  modport gram(input valid, input row, input count, input code, input last);
  modport sel(input valid, input row, input count, input code, input last);
  modport mon(input valid, input row, input count, input code, input last);

endinterface
