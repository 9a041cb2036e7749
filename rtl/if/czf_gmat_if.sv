// Upper triangle of G, one entry a beat, from czf_gram to czf_gj.
interface czf_gmat_if;
  import czf_pkg::*;

  logic                valid;
  logic [ GROUP_W-1:0] grp;
  logic                grp_first;  // job's first group
  logic                grp_last;  // job's last group
  logic [STREAM_W-1:0] row;
  logic [STREAM_W-1:0] col;  // col >= row
  logic                last;  // last entry of this group
  cfp_t                data;

  modport gram(
      output valid,
      output grp,
      output grp_first,
      output grp_last,
      output row,
      output col,
      output last,
      output data
  );

  modport gj(
      input valid,
      input grp,
      input grp_first,
      input grp_last,
      input row,
      input col,
      input last,
      input data
  );

endinterface
