// Job fields, input rows, group records and half-word writes of the weight product.
module czf_wprod_ctl
  import czf_pkg::*;
#(
    parameter int STORE_DEPTH = 64,
    parameter int DELAY_DEPTH = 256,
    parameter int RECORDS = 32,
    // Events of a group, in cycles after its row 0 is in the stores, as A + B * P
    parameter int W_START = 8,
    parameter int RESID_START = 24,  // + P
    parameter int FIX_START = 46,  // + 2P
    parameter int NORM_TAKE = 80,  // + 3P
    parameter int WORD_WRITE = 112 + LIMIT_LAT,  // + 4P
    parameter int SCALE_DELAY = 44 + LIMIT_LAT,  // + P, corrected weight to its scaling
    // The same events at F = 16, where the norms and the limit step take longer
    parameter int NORM_TAKE_WIDE = NORM_TAKE + FADD_LAT,
    parameter int WORD_WRITE_WIDE = WORD_WRITE + FADD_LAT + NANT - NLANE,
    parameter int SCALE_DELAY_WIDE = SCALE_DELAY + FADD_LAT + NANT - NLANE,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH),
    localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Job
    input  logic                                 start,
    input  logic                                 flush,
    input  logic [        NANT-1:0]              ant_mask,
    input  logic [ ANT_COUNT_W-1:0]              job_nt,
    input  logic                                 job_wide,
    input  logic [    COUNT8_W-1:0]              job_k,
    input  logic [    PERIOD_W-1:0]              period,
    input  logic                                 job_frobenius,
    input  fp_t                                  job_gain,
    input  logic                                 job_bank,
    input  logic                                 job_limit,
    input  fp_t  [        NANT-1:0]              job_ant_limit,
    // Job fields for the stages
    output logic                                 clear,
    output logic [    COUNT8_W-1:0]              k,
    output logic [ ANT_COUNT_W-1:0]              nt,              // active antennas, rows of W
    output logic                                 wide,            // F = 16
    output logic [     NSTREAM-1:0]              lane_used,
    output logic [        NANT-1:0]              row_used,
    output fp_t                                  gain,
    output logic                                 frobenius,
    output logic [        NANT-1:0][  ANT_W-1:0] antenna,         // physical antenna of each row
    output logic [        NANT-1:0][NSTREAM-1:0] entry_used,
    output logic [        NANT-1:0]              ant_used,
    output logic                                 limit,
    output fp_t  [        NANT-1:0]              ant_limit,
    output logic [DELAY_ADDR_W-1:0]              scale_delay,
    // X rows in, and the H reads that go with them
    input  logic                                 ginv_valid,
    input  logic [     GROUP_W-1:0]              ginv_grp,
    input  logic                                 ginv_grp_last,
    input  logic [    STREAM_W-1:0]              ginv_row,
    input  logic                                 ginv_last,
    input  logic                                 ginv_identity,
    input  cfp_t [     NSTREAM-1:0]              ginv_data,
    output logic                                 h_read,
    output logic [     GROUP_W-1:0]              h_grp,
    output logic [    STREAM_W-1:0]              h_row,
    output logic                                 h_beat,
    // Rows of X and H beat 0 into the stores, two cycles after the X row
    output logic                                 row_valid,
    output logic [    STREAM_W-1:0]              row_index,
    output logic                                 row_last,
    output cfp_t [     NSTREAM-1:0]              x_data,
    output logic [STORE_ADDR_W-1:0]              row_addr,
    // Rows of H beat 1 into the stores at F = 16, K cycles after beat 0
    output logic                                 upper_valid,
    output logic [    STREAM_W-1:0]              upper_index,
    output logic                                 upper_last,
    output logic                                 h_we,
    output logic [STORE_ADDR_W-1:0]              h_addr,
    // Stage starts
    output logic                                 w_start,
    output logic                                 resid_start,
    output logic                                 resid_identity,
    output logic                                 fix_start,
    output logic                                 fix_identity,
    output logic                                 norm_take,
    // Half-word writes, two beats a group
    output logic                                 word_valid,
    output logic                                 word_bank,
    output logic                                 word_half,
    output logic [     GROUP_W-1:0]              word_grp,
    output logic                                 word_last,
    output logic                                 sat_valid,
    input  logic                                 limited,
    output logic                                 word_limited,
    // Overflow of the stages
    input  logic                                 w_overflow,
    input  logic                                 resid_overflow,
    input  logic                                 fix_overflow,
    input  logic                                 norm_overflow,
    input  logic                                 out_overflow,
    input  logic                                 limit_overflow,
    output logic                                 overflow
);

  localparam int RECORD_W = $clog2(RECORDS);
  localparam int TIME_W = 10;

  // JOB
  // The job's fields are registered once here, so that no stage starts from the port. They are
  // stable long before a job's first row arrives.
  assign clear = start || flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k         <= '0;
      nt        <= '0;
      wide      <= 1'b0;
      frobenius <= 1'b0;
      limit     <= 1'b0;
      lane_used <= '0;
      row_used  <= '0;
      ant_used  <= '0;
    end else begin
      k         <= job_k;
      nt        <= job_nt;
      wide      <= job_wide;
      frobenius <= job_frobenius;
      limit     <= job_limit;
      ant_used  <= ant_mask;
      for (int j = 0; j < NSTREAM; j++) lane_used[j] <= COUNT8_W'(j) < job_k;
      for (int a = 0; a < NANT; a++) row_used[a] <= ANT_COUNT_W'(a) < job_nt;
    end
  end

  always_ff @(posedge clk) begin
    gain      <= job_gain;
    ant_limit <= job_ant_limit;
  end

  // Active antenna a drives the a-th set bit of the mask.
  logic [NANT-1:0][  ANT_W-1:0] antenna_next;
  logic [NANT-1:0][NSTREAM-1:0] entry_used_next;

  always_comb begin
    logic [ANT_COUNT_W-1:0] count;
    count = '0;
    antenna_next = '0;
    for (int p = 0; p < NANT; p++) begin
      if (ant_mask[p]) begin
        antenna_next[count[ANT_W-1:0]] = ANT_W'(p);
        count = count + 1'b1;
      end
    end
    for (int p = 0; p < NANT; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        entry_used_next[p][c] = ant_mask[p] && lane_used[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      antenna    <= '0;
      entry_used <= '0;
    end else begin
      antenna    <= antenna_next;
      entry_used <= entry_used_next;
    end
  end

  // Taken at the job's start, so the delay line reads known addresses between jobs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_delay <= '0;
    end else if (start) begin
      scale_delay <= DELAY_ADDR_W'(job_wide ? SCALE_DELAY_WIDE : SCALE_DELAY)
          + DELAY_ADDR_W'(period);
    end
  end

  // INPUT
  // X rows wait two cycles for the H rows read with them. A row in a flush cycle is dropped.
  // Rows of the ring stores are written in order, so their write addresses are plain counters
  // that the RAM pins take straight from a flop.
  logic                row_take;
  logic [         1:0] x_valid;
  logic [STREAM_W-1:0] x_row      [2];
  logic [         1:0] x_last;
  logic [ GROUP_W-1:0] x_grp      [2];
  logic [         1:0] x_last_grp;
  logic [         1:0] x_identity;
  cfp_t [ NSTREAM-1:0] x_delay    [2];

  assign row_take = ginv_valid && !flush;

  // Beat 0 of each H row is read with its X row. At F = 16 beat 1 of the group's rows follows in
  // the K cycles after the last X row, while czf_gram still holds the group.
  logic                upper_read;
  logic [STREAM_W-1:0] upper_row;
  logic [ GROUP_W-1:0] upper_grp;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      upper_read <= 1'b0;
      upper_row  <= '0;
    end else if (row_take && ginv_last && wide) begin
      upper_read <= 1'b1;
      upper_row  <= '0;
    end else if (upper_read) begin
      upper_row  <= upper_row + 1'b1;
      upper_read <= COUNT8_W'(upper_row) + 1'b1 < k;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_grp <= '0;
    end else if (row_take && ginv_last) begin
      upper_grp <= ginv_grp;
    end
  end

  assign h_read = row_take || upper_read;
  assign h_grp  = upper_read ? upper_grp : ginv_grp;
  assign h_row  = upper_read ? upper_row : ginv_row;
  assign h_beat = upper_read;

  logic [         1:0] upper_delay;
  logic [STREAM_W-1:0] upper_row_delay[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      x_valid     <= '0;
      upper_delay <= '0;
      row_addr    <= '0;
      h_addr      <= '0;
    end else begin
      x_valid     <= {x_valid[0], row_take};
      upper_delay <= {upper_delay[0], upper_read};
      if (x_valid[1]) row_addr <= row_addr + 1'b1;
      if (h_we) h_addr <= h_addr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_row           <= '{default: '0};
      x_last          <= '0;
      x_grp           <= '{default: '0};
      x_last_grp      <= '0;
      x_identity      <= '0;
      upper_row_delay <= '{default: '0};
    end else begin
      x_row[0]           <= ginv_row;
      x_last[0]          <= ginv_last;
      x_grp[0]           <= ginv_grp;
      x_last_grp[0]      <= ginv_grp_last;
      x_identity[0]      <= ginv_identity;
      x_row[1]           <= x_row[0];
      x_last[1]          <= x_last[0];
      x_grp[1]           <= x_grp[0];
      x_last_grp[1]      <= x_last_grp[0];
      x_identity[1]      <= x_identity[0];
      upper_row_delay[0] <= upper_row;
      upper_row_delay[1] <= upper_row_delay[0];
    end
  end

  always_ff @(posedge clk) begin
    x_delay[0] <= ginv_data;
    x_delay[1] <= x_delay[0];
  end

  assign row_valid   = x_valid[1];
  assign row_index   = x_row[1];
  assign row_last    = x_last[1];
  assign x_data      = x_delay[1];
  assign upper_valid = upper_delay[1];
  assign upper_index = upper_row_delay[1];
  assign upper_last  = COUNT8_W'(upper_row_delay[1]) == k - 1'b1;
  assign h_we        = x_valid[1] || upper_delay[1];

  // GROUP RECORDS
  // Each group's events are timed from the cycle its row 0 enters the stores. A record lives
  // until the group's first half-word is written, up to 25 groups at K = 1 and F = 8.
  typedef struct packed {
    logic [TIME_W-1:0]  origin;
    logic [GROUP_W-1:0] grp;
    logic               last;
    logic               identity;
  } record_t;

  typedef enum logic [2:0] {
    EVENT_W,
    EVENT_RESID,
    EVENT_FIX,
    EVENT_NORM,
    EVENT_WORD,
    EVENT_COUNT
  } event_e;

  logic    [     TIME_W-1:0]               now;
  record_t                                 records      [RECORDS];
  logic    [    RECORDS-1:0]               record_valid;
  logic    [   RECORD_W-1:0]               record_write;
  logic    [EVENT_COUNT-1:0][RECORD_W-1:0] event_record;
  logic    [EVENT_COUNT-1:0][  TIME_W-1:0] event_offset;
  logic    [EVENT_COUNT-1:0]               event_due;
  logic    [EVENT_COUNT-1:0]               event_fire;
  logic                                    record_new;

  assign record_new = x_valid[1] && x_row[1] == '0;

  // Offsets are one short, so the event flops fire on the exact cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_offset <= '0;
    end else begin
      event_offset[EVENT_W] <= TIME_W'(W_START - 1);
      event_offset[EVENT_RESID] <= TIME_W'(RESID_START - 1) + TIME_W'(period);
      event_offset[EVENT_FIX] <= TIME_W'(FIX_START - 1) + TIME_W'(period) * 2;
      event_offset[EVENT_NORM]  <= TIME_W'(wide ? NORM_TAKE_WIDE - 1 : NORM_TAKE - 1)
          + TIME_W'(period) * 3;
      event_offset[EVENT_WORD]  <= TIME_W'(wide ? WORD_WRITE_WIDE - 2 : WORD_WRITE - 2)
          + TIME_W'(period) * 4;
    end
  end

  always_comb begin
    for (int e = 0; e < EVENT_COUNT; e++) begin
      event_due[e] = record_valid[event_record[e]]
          && now == records[event_record[e]].origin + event_offset[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      record_valid <= '0;
      record_write <= '0;
      event_record <= '0;
      event_fire   <= '0;
    end else begin
      event_fire <= event_due;
      for (int e = 0; e < EVENT_COUNT; e++) begin
        if (event_due[e]) event_record[e] <= event_record[e] + 1'b1;
      end
      if (event_due[EVENT_WORD]) record_valid[event_record[EVENT_WORD]] <= 1'b0;
      if (record_new) begin
        record_valid[record_write] <= 1'b1;
        record_write               <= record_write + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records        <= '{default: '0};
      resid_identity <= 1'b0;
      fix_identity   <= 1'b0;
    end else begin
      if (record_new) begin
        records[record_write] <= '{
            origin: now,
            grp: x_grp[1],
            last: x_last_grp[1],
            identity: x_identity[1]
        };
      end
      resid_identity <= records[event_record[EVENT_RESID]].identity;
      fix_identity   <= records[event_record[EVENT_FIX]].identity;
    end
  end

  assign w_start     = event_fire[EVENT_W];
  assign resid_start = event_fire[EVENT_RESID];
  assign fix_start   = event_fire[EVENT_FIX];
  assign norm_take   = event_fire[EVENT_NORM];

  // HALF-WORD WRITES
  // The word event fires a cycle ahead of the group's write time and sends the half without the
  // group's last entry. The half of the job's highest masked antenna, which holds that entry,
  // follows in the write time itself, with the last flag, the saturation count and the limited
  // flag of the group.
  logic last_half;
  logic second_beat;
  logic group_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_half <= 1'b0;
    end else begin
      last_half <= |ant_mask[NANT-1:NANT/NHALF];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      second_beat <= 1'b0;
    end else begin
      second_beat <= event_fire[EVENT_WORD];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_grp   <= '0;
      group_last <= 1'b0;
      word_half  <= 1'b0;
      word_bank  <= '0;
    end else begin
      if (event_due[EVENT_WORD]) begin
        word_grp   <= records[event_record[EVENT_WORD]].grp;
        group_last <= records[event_record[EVENT_WORD]].last;
      end
      word_half <= event_due[EVENT_WORD] ? !last_half : last_half;
      word_bank <= job_bank;
    end
  end

  assign word_valid   = event_fire[EVENT_WORD] || second_beat;
  assign word_last    = second_beat && group_last;
  assign sat_valid    = second_beat;
  assign word_limited = second_beat && limited;

  // OVERFLOW
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if (w_overflow || resid_overflow || fix_overflow || norm_overflow || limit_overflow
        || out_overflow) begin
      overflow <= 1'b1;
    end
  end

endmodule
