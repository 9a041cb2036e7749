// Weight half-word writes from czf_wprod into the shadow bank of czf_wmem, two beats a group.
interface czf_wwrite_if;
  import czf_pkg::*;

  localparam int WADDR_W = GROUP_W + 1;  // antenna half above the group

  logic                 valid;
  logic                 bank;
  logic   [WADDR_W-1:0] addr;  // {half, group}, half 1 holds antennas 8 to 15
  logic                 last;  // second beat of the job's last group
  whalf_t               data;

  modport wprod(output valid, output bank, output addr, output last, output data);
  modport wmem(input valid, input bank, input addr, input last, input data);
  modport mon(input valid, input bank, input addr, input last);

endinterface
