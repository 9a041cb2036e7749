// Dispatch grant and job completion between czf_jobctl and the bank table in czf_seq.
interface czf_bank_if;
  import czf_pkg::*;

  logic       disp_req;  // level until disp_grant
  logic       disp_grant;  // pulse in the cycle that moves the shadow to WRITING
  logic       grant_bank;

  logic       job_end;  // pulse
  logic       job_ok;  // READY when set, EMPTY otherwise
  logic       job_bank;
  bank_meta_t job_meta;

  modport jobctl(
      output disp_req,
      input disp_grant,
      input grant_bank,
      output job_end,
      output job_ok,
      output job_bank,
      output job_meta
  );

  modport seq(
      input disp_req,
      output disp_grant,
      output grant_bank,
      input job_end,
      input job_ok,
      input job_bank,
      input job_meta
  );

endinterface
