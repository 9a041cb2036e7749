// Report-reader status between czf_jobctl and czf_rdma.
interface czf_rd_if;
  import czf_pkg::*;

  logic error;  // pulse on the first SLVERR or DECERR beat of a job
  logic idle;  // no read outstanding and no beat owed

  modport jobctl(input error, input idle);
  modport rdma(output error, output idle);

endinterface
