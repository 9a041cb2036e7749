// Weight-word writes from czf_wprod into the shadow bank of czf_wmem.
interface czf_wwrite_if;
  import czf_pkg::*;

  logic                 valid;
  logic                 bank;
  logic   [GROUP_W-1:0] addr;
  logic                 last;  // job's last group
  wword_t               data;

  modport wprod(output valid, output bank, output addr, output last, output data);
  modport wmem(input valid, input bank, input addr, input last, input data);
  modport mon(input valid, input bank, input addr, input last);

endinterface
