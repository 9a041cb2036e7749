// Up to two angles a beat from czf_unpack to czf_givens, both of one user and group.
interface czf_angle_if;
  import czf_pkg::*;

  logic                                  valid;
  logic [        1:0]                    angle_valid;
  logic [        1:0]                    is_psi;
  logic [        1:0][   DESC_ROW_W-1:0] row;  // l for psi, k for phi, from 0
  logic [        1:0][       LANE_W-1:0] col;  // i, from 0
  logic [        1:0][ANGLE_INDEX_W-1:0] index;  // angle in units of 2*pi/1024
  logic [ USER_W-1:0]                    user;
  logic [GROUP_W-1:0]                    grp;
  logic                                  user_last;  // last beat of this user in this group
  logic                                  grp_first;  // job's first group
  logic                                  grp_last;  // job's last group

  modport unpack(
      output valid,
      output angle_valid,
      output is_psi,
      output row,
      output col,
      output index,
      output user,
      output grp,
      output user_last,
      output grp_first,
      output grp_last
  );

  modport givens(
      input valid,
      input angle_valid,
      input is_psi,
      input row,
      input col,
      input index,
      input user,
      input grp,
      input user_last,
      input grp_first,
      input grp_last
  );

endinterface
