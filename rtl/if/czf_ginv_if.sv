// Rows of X = G^-1, or of I, one row a beat, from czf_gj to czf_wprod.
interface czf_ginv_if;
  import czf_pkg::*;

  // A group's first row leaves GINV_LAT_CYCLES + GINV_LAT_PERIODS * 8K cycles after its last G entry.
  localparam int GINV_LAT_CYCLES = 32;
  localparam int GINV_LAT_PERIODS = 4;

  logic                valid;  // K beats on consecutive cycles a group
  logic [ GROUP_W-1:0] grp;
  logic                grp_last;  // job's last group
  logic [STREAM_W-1:0] row;  // 0 to K-1 in order
  logic                last;  // row K-1
  logic                identity;  // X = I (SU job or flagged group)
  cfp_t [ NSTREAM-1:0] data;  // X[row][0..7], +0 at columns K and above

  modport gj(
      output valid,
      output grp,
      output grp_last,
      output row,
      output last,
      output identity,
      output data
  );

  modport wprod(
      input valid,
      input grp,
      input grp_last,
      input row,
      input last,
      input identity,
      input data
  );

endinterface
