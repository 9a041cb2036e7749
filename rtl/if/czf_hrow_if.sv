// Reads of H rows by group from the czf_gram skew buffer, for czf_wprod.
interface czf_hrow_if;
  import czf_pkg::*;

  logic                rd_en;
  logic [ GROUP_W-1:0] rd_grp;
  logic [STREAM_W-1:0] rd_row;
  logic                rd_beat;  // 0 at F = 8
  cfp_t [   NLANE-1:0] rd_data;  // two cycles after rd_en; active antennas, zero above

  modport gram(input rd_en, input rd_grp, input rd_row, input rd_beat, output rd_data);
  modport wprod(output rd_en, output rd_grp, output rd_row, output rd_beat, input rd_data);

endinterface
