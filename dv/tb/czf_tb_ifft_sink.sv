module czf_tb_ifft_sink
  import czf_pkg::*;
  import czf_tb_pkg::*;
(
    input logic                         clk,
    input longint                       cycle,
    input logic                         in_reset,
    input logic                         s_axis_tvalid,
    input logic   [    AXIS_DATA_W-1:0] s_axis_tdata,
    input logic   [    AXIS_USER_W-1:0] s_axis_tuser,
    input logic                         s_axis_tlast,
    input logic                         m_axis_tvalid,
    input logic   [AXIS_OUT_DATA_W-1:0] m_axis_tdata,
    input logic   [    AXIS_USER_W-1:0] m_axis_tuser,
    input logic                         m_axis_tlast
);

  localparam int HISTORY = TONE_LAT + 1;
  localparam longint LATENCY = longint'(TONE_LAT);

  // Eight input lanes, and 16 output antennas of the same 32-bit form.
  typedef struct packed {
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_USER_W-1:0] tuser;
    logic                   tlast;
  } beat_t;

  typedef struct packed {
    logic [AXIS_OUT_DATA_W-1:0] tdata;
    logic [AXIS_USER_W-1:0]     tuser;
    logic                       tlast;
  } out_beat_t;

  typedef struct packed {
    logic  valid;
    int    index;  // tone line number among the tone lines
    beat_t beat;
  } input_t;

  out_beat_t expect_list[$];
  input_t history[HISTORY];
  longint last_reset_cycle = -1;
  int tones_in;

  // Statistics
  int unsigned tones_checked;
  int unsigned tones_wrong;
  int unsigned tones_dropped;
  int unsigned valid_wrong;

  // LOAD
  initial begin : load
    int fd;
    int line_number;
    string text;
    string line;
    words_t words;
    hex_t value[3];

    foreach (history[i]) history[i] = '0;
    if ($value$plusargs("case=%s", case_dir)) begin
      fd = open_case_file("expect.txt");
      line_number = 0;
      forever begin
        if (!read_line(fd, text)) break;
        line_number++;
        line = clean_line(text);
        if (line.len() == 0) continue;
        words = split_words(line);
        if (!(words.size() == 3 && parse_hex(
                words[0], AXIS_OUT_DATA_W, value[0]
            ) && parse_hex(
                words[1], AXIS_USER_W, value[1]
            ) && parse_hex(
                words[2], 1, value[2]
            ))) begin
          file_error("expect.txt", line_number, line);
          continue;
        end
        expect_list.push_back('{tdata: value[0][AXIS_OUT_DATA_W-1:0],
                              tuser: value[1][AXIS_USER_W-1:0], tlast: value[2][0]});
      end
      if (fd != 0) $fclose(fd);
    end
  end

  // Lanes or antennas from the highest down, 32 bits each.
  function automatic string lanes(logic [AXIS_OUT_DATA_W-1:0] data, int count);
    string text;
    text = "";
    for (int lane = count - 1; lane >= 0; lane--) begin
      text = {text, $sformatf("%h", data[32*lane+:32])};
      if (lane > 0) text = {text, "_"};
    end
    return text;
  endfunction

  // CHECK
  // A tone presented in cycle c leaves in c + L when the block is out of
  // reset in every cycle from c to c + L, and is lost otherwise.
  always @(posedge clk) begin : check_output
    longint sample_cycle;
    longint input_cycle;
    input_t entry;
    bit expected_valid;
    out_beat_t expected;
    sample_cycle = cycle;

    if (in_reset === 1'b1) last_reset_cycle = sample_cycle;

    entry = '0;
    if (s_axis_tvalid === 1'b1) begin
      entry.valid = 1'b1;
      entry.index = tones_in;
      entry.beat  = '{tdata: s_axis_tdata, tuser: s_axis_tuser, tlast: s_axis_tlast};
      tones_in++;
    end
    history[int'(sample_cycle%longint'(HISTORY))] = entry;

    input_cycle = sample_cycle - LATENCY;
    if (sample_cycle >= longint'(RESET_LAG)) begin
      entry = (input_cycle >= 0) ? history[int'(input_cycle%longint'(HISTORY))] : '0;
      expected_valid = entry.valid && last_reset_cycle < input_cycle;
      if (entry.valid && !expected_valid && input_cycle >= 0) begin
        tones_dropped++;
      end

      if (m_axis_tvalid !== expected_valid) begin
        valid_wrong++;
        fail($sformatf(
             {
               "m_axis_tvalid is %b, expected %b ",
               "(input cycle %0d: s_axis_tvalid %b, last reset cycle %0d)"
             },
             m_axis_tvalid,
             expected_valid,
             input_cycle,
             entry.valid,
             last_reset_cycle
             ));
      end else if (expected_valid) begin
        tones_checked++;
        if (entry.index >= expect_list.size()) begin
          fail($sformatf(
               "tone %0d from input cycle %0d has no line in expect.txt", entry.index, input_cycle
               ));
        end else begin
          expected = expect_list[entry.index];
          if (m_axis_tdata !== expected.tdata || m_axis_tuser !== expected.tuser ||
              m_axis_tlast !== expected.tlast) begin
            tones_wrong++;
            fail($sformatf(
                 {
                   "tone %0d from input cycle %0d differs\n",
                   "  stimulus tuser %h tlast %b tdata %s\n",
                   "  expected tuser %h tlast %b tdata %s\n",
                   "  seen     tuser %h tlast %b tdata %s"
                 },
                 entry.index,
                 input_cycle,
                 entry.beat.tuser,
                 entry.beat.tlast,
                 lanes(
                     AXIS_OUT_DATA_W'(entry.beat.tdata), NSTREAM
                 ),
                 expected.tuser,
                 expected.tlast,
                 lanes(
                     expected.tdata, NANT
                 ),
                 m_axis_tuser,
                 m_axis_tlast,
                 lanes(
                     m_axis_tdata, NANT
                 )
                 ));
          end else begin
            pass();
          end
        end
      end
    end
  end

  function automatic int unsigned expect_lines();
    return expect_list.size();
  endfunction

  function automatic void report();
    string text;
    text = $sformatf(
        "ifft sink: %0d tones presented, %0d checked, %0d wrong, ",
        tones_in,
        tones_checked,
        tones_wrong
    );
    text = {
      text,
      $sformatf("%0d lost to reset, %0d cycles with a wrong tvalid", tones_dropped, valid_wrong)
    };
    $display("%s", text);
  endfunction

endmodule
