// Report buffer read port, partition and fill levels between czf_rdma and czf_unpack.
interface czf_report_if;
  import czf_pkg::*;

  localparam int REPORT_WORDS = 512;  // 128-bit words over both banks
  localparam int REPORT_ROWS = REPORT_WORDS / 2;  // a bank holds the even or the odd words
  localparam int ROW_W = $clog2(REPORT_ROWS);
  localparam int RING_W = $clog2(REPORT_WORDS);  // word index inside one slice
  localparam int SLICE_W = RING_W + 1;  // slice size in words, up to REPORT_WORDS
  localparam int STREAM_WORD_W = 15;  // words of one report, 16,394 with 11-bit layout fields
  localparam int STREAM_BIT_W = STREAM_WORD_W + 7;

  // Layout registers as the reader sees them (czf_unpack passes them on)
  layout_cfg_t [NLAYOUT-1:0]                    layout_cfg;

  // Slice of each user, even sized, valid while part_valid is high
  logic                                         part_valid;
  logic        [  NUSER-1:0][        ROW_W-1:0] base_row;
  logic        [  NUSER-1:0][      SLICE_W-1:0] size;

  // Words of each report counted from its first 16-byte beat
  logic        [  NUSER-1:0][STREAM_WORD_W-1:0] level;  // written and readable
  logic        [  NUSER-1:0][STREAM_WORD_W-1:0] freed;  // no longer needed

  // Buffer read, data one cycle after rd_en. Only words already written are read, so a read never
  // meets the write of the same row.
  logic        [        1:0]                    rd_en;  // even bank, odd bank
  logic        [        1:0][        ROW_W-1:0] rd_row;
  logic        [        1:0][   AXI_DATA_W-1:0] rd_data;

  modport rdma(
      input layout_cfg,
      output part_valid,
      output base_row,
      output size,
      output level,
      input freed,
      input rd_en,
      input rd_row,
      output rd_data
  );

  modport unpack(
      output layout_cfg,
      input part_valid,
      input base_row,
      input size,
      input level,
      output freed,
      output rd_en,
      output rd_row,
      input rd_data
  );

endinterface
