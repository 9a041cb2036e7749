// Selection table from the register block: what czf_sel reads whole, and a read port by candidate.
interface czf_seltab_if;
  import czf_pkg::*;

  localparam int READ_LAT = 1;  // index to read data

  typedef struct packed {logic [2:0] nc;} cand_streams_t;  // 1..4

  typedef struct packed {
    cand_streams_t [NCAND-1:0]               cand;
    logic [NSAMPLE-1:0][GROUP_W-1:0] sample;
    fp_t                                     alpha2;
    fp_t                                     min_metric;
  } sel_shared_t;

  sel_shared_t entries;  // stable while a selection job is queued or running

  // Candidate reads, registered
  logic rd_en;
  logic [CAND_W-1:0] rd_cand;
  sel_cand_t rd_data;  // candidate rd_cand, held between reads

  // Sample reads, registered every cycle
  logic [SAMPLE_W-1:0] last_index;  // S - 1 of the job
  logic [GROUP_W-1:0] last_sample;  // sample group last_index
  logic table_bad;  // samples 0 to last_index not increasing, or a threshold out of range

  modport regs(
      output entries,
      input rd_en,
      input rd_cand,
      output rd_data,
      input last_index,
      output last_sample,
      output table_bad
  );

  modport jobctl(
      output rd_en,
      output rd_cand,
      input rd_data,
      output last_index,
      input last_sample,
      input table_bad
  );

  modport sel(input entries);

endinterface
