// Columns of each user's V, eight antennas a beat, from czf_givens to czf_gram and czf_sel.
interface czf_vcol_if;
  import czf_pkg::*;

  logic                valid;
  logic [ GROUP_W-1:0] grp;
  logic                grp_first;  // job's first group
  logic                grp_last;  // job's last group
  logic [  USER_W-1:0] user;
  logic [STREAM_W-1:0] stream;  // row of H, users in order
  logic                beat;  // compact rows 8 to 15, F = 16 only
  logic                first;  // beat 0 of stream 0 of this group
  logic                last;  // last beat of stream K-1 of this group
  cfp_t [   NLANE-1:0] data;  // active antennas of the beat in mask order, zero from Nt

  modport givens(
      output valid,
      output grp,
      output grp_first,
      output grp_last,
      output user,
      output stream,
      output beat,
      output first,
      output last,
      output data
  );

  modport sel(
      input valid,
      input grp,
      input grp_first,
      input grp_last,
      input user,
      input stream,
      input beat,
      input first,
      input last,
      input data
  );

  modport gram(
      input valid,
      input grp,
      input grp_first,
      input grp_last,
      input user,
      input stream,
      input beat,
      input first,
      input last,
      input data
  );

endinterface
