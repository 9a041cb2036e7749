module czf_tb_axi_mem
  import czf_pkg::*;
  import czf_tb_pkg::*;
(
    input  logic                    clk,
    input  longint                  cycle,
    input  logic                    in_reset,
    input  logic   [  AXI_ID_W-1:0] arid,
    input  logic   [AXI_ADDR_W-1:0] araddr,
    input  logic   [           7:0] arlen,
    input  logic                    arvalid,
    output logic                    arready,
    output logic   [  AXI_ID_W-1:0] rid,
    output logic   [AXI_DATA_W-1:0] rdata,
    output logic   [           1:0] rresp,
    output logic                    rlast,
    output logic                    rvalid,
    input  logic                    rready
);

  localparam int BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int BEAT_INDEX_W = AXI_ADDR_W - BEAT_SHIFT;

  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    beat_index_t         first_beat;
    logic [7:0]          len;              // beats minus one
    int                  beats_done;
    longint              handshake_cycle;
    longint              target_cycle;     // wanted cycle of the last beat
    longint              deadline_cycle;   // latest cycle of the last beat
  } burst_t;

  // CONTENTS
  logic [AXI_DATA_W-1:0] beats[beat_index_t];
  logic [1:0] error_resp[beat_index_t];
  string hold_signal[beat_index_t];  // beats given only in a set cycle after a signal
  longint hold_delay[beat_index_t];
  int latency_min = AXI_LATENCY_MIN_DEFAULT;
  int latency_max = AXI_LATENCY_MAX_DEFAULT;
  int arready_delay_max = AXI_ARREADY_DELAY_DEFAULT;

  // STATE
  burst_t bursts[$];
  int arready_delay;
  int arvalid_wait;

  // Statistics
  int unsigned bursts_taken;
  int unsigned beats_sent;
  int unsigned error_beats_sent;
  longint latency_seen_min = -1;
  longint latency_seen_max = -1;
  int unsigned late_bursts;
  int unsigned held_beats_sent;

  czf_tb_random random_latency;
  czf_tb_random random_idle;

  // LOAD
  initial begin : load
    int fd;
    int line_number;
    int unsigned seed;
    bit ok;
    string text;
    string line;
    words_t words;
    hex_t value[2];
    longint low;
    longint high;

    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_latency = new(seed, 3);
    random_idle = new(seed, 4);

    if ($value$plusargs("case=%s", case_dir)) begin
      fd = open_case_file("memory.txt");
      line_number = 0;
      forever begin
        if (!read_line(fd, text)) break;
        line_number++;
        line = clean_line(text);
        if (line.len() == 0) continue;
        words = split_words(line);
        case (words[0])
          "error": begin
            ok = words.size() == 3 && parse_hex(words[1], AXI_ADDR_W, value[0]) &&
                parse_hex(words[2], 2, value[1]) && value[0][BEAT_SHIFT-1:0] == 0 &&
                value[1][1:0] inside {2'b10, 2'b11};
            if (ok) error_resp[value[0][AXI_ADDR_W-1:BEAT_SHIFT]] = value[1][1:0];
          end
          "hold": begin
            ok = words.size() == 4 && parse_hex(words[1], AXI_ADDR_W, value[0]) &&
                parse_decimal(words[3], high) && value[0][BEAT_SHIFT-1:0] == 0 && high >= 1;
            if (ok) begin
              hold_signal[value[0][AXI_ADDR_W-1:BEAT_SHIFT]] = words[2];
              hold_delay[value[0][AXI_ADDR_W-1:BEAT_SHIFT]]  = high;
            end
          end
          "latency": begin
            ok = words.size() == 3 && parse_decimal(words[1], low) &&
                parse_decimal(words[2], high) && low >= 1 && high >= low && high < 1_000_000;
            if (ok) begin
              latency_min = int'(low);
              latency_max = int'(high);
            end
          end
          "arready_delay": begin
            ok = words.size() == 2 && parse_decimal(words[1], high) && high < 1_000_000;
            if (ok) arready_delay_max = int'(high);
          end
          default: begin
            ok = words.size() == 2 && parse_hex(words[0], AXI_ADDR_W, value[0]) &&
                parse_hex(words[1], AXI_DATA_W, value[1]) && value[0][BEAT_SHIFT-1:0] == 0;
            if (ok) beats[value[0][AXI_ADDR_W-1:BEAT_SHIFT]] = value[1][AXI_DATA_W-1:0];
          end
        endcase
        if (!ok) file_error("memory.txt", line_number, line);
      end
      if (fd != 0) $fclose(fd);
    end
    arready_delay = random_latency.range(0, arready_delay_max);
  end

  function automatic logic [AXI_DATA_W-1:0] beat_data(beat_index_t index);
    return beats.exists(index) ? beats[index] : '0;
  endfunction

  function automatic logic [1:0] beat_resp(beat_index_t index);
    return error_resp.exists(index) ? error_resp[index] : 2'b00;
  endfunction

  // Cycle in which a held beat must be given, or -1 while its signal is not raised.
  function automatic longint hold_cycle(beat_index_t index);
    string name;
    name = hold_signal[index];
    if (!signal_stamps.exists(name) || signal_stamps[name].size() == 0) return -1;
    return signal_stamps[name][0] + hold_delay[index];
  endfunction

  function automatic longint beats_left(burst_t burst);
    return longint'(burst.len) + 64'd1 - longint'(burst.beats_done);
  endfunction

  // SCHEDULE
  // The last beat of a burst aims at a random latency in the case's range.
  // A beat is held back only while every outstanding burst can still meet
  // its latest cycle, so the memory keeps its own contract.
  always @(posedge clk) begin : serve
    longint sample_cycle;
    longint drive_cycle;
    bit ar_handshake;
    bit r_handshake;
    bit hold_allowed;
    bit wanted;
    bit send;
    longint given_cycle;
    longint remaining;
    longint latency;
    int burst_beats;
    int longest;
    burst_t burst;
    beat_index_t index;
    sample_cycle = cycle;
    drive_cycle  = cycle + 1;

    if (in_reset === 1'b1) begin
      bursts.delete();
      arvalid_wait = 0;
      arready <= (arready_delay == 0);
      rvalid  <= 1'b0;
    end else begin
      ar_handshake = arvalid === 1'b1 && arready === 1'b1;
      r_handshake  = rvalid === 1'b1 && rready === 1'b1;

      // Master rules that need the memory's view
      if (bursts.size() > 0 && rready !== 1'b1) begin
        fail($sformatf("RREADY is %b with %0d reads outstanding", rready, bursts.size()));
      end
      if (ar_handshake && bursts.size() >= MAX_OUTSTANDING) begin
        fail($sformatf("read at %h issued with %0d reads already outstanding", araddr, bursts.size()
             ));
      end

      // Beat taken in the cycle that ends
      if (r_handshake && bursts.size() > 0) begin
        bursts[0].beats_done++;
        beats_sent++;
        if (rresp != 2'b00) error_beats_sent++;
        if (bursts[0].beats_done > int'(bursts[0].len)) begin
          burst   = bursts.pop_front();
          latency = sample_cycle - burst.handshake_cycle;
          if (latency_seen_min < 0 || latency < latency_seen_min) latency_seen_min = latency;
          if (latency > latency_seen_max) latency_seen_max = latency;
          if (sample_cycle > burst.deadline_cycle) late_bursts++;
        end
      end

      // Address taken in the cycle that ends
      if (ar_handshake) begin
        burst.id = arid;
        burst.first_beat = araddr[AXI_ADDR_W-1:BEAT_SHIFT];
        burst.len = arlen;
        burst.beats_done = 0;
        burst.handshake_cycle = sample_cycle;
        burst_beats = int'(arlen) + 1;
        longest = (latency_max > burst_beats) ? latency_max : burst_beats;
        latency = longint'(
            random_latency.range((latency_min > burst_beats) ? latency_min : burst_beats, longest));
        burst.target_cycle = sample_cycle + latency;
        burst.deadline_cycle = sample_cycle + longint'(longest);
        bursts.push_back(burst);
        bursts_taken++;
        arvalid_wait  = 0;
        arready_delay = random_latency.range(0, arready_delay_max);
      end else if (arvalid === 1'b1) begin
        arvalid_wait++;
      end
      arready <= (arvalid_wait >= arready_delay);

      // Beat for the cycle that starts
      if (rvalid === 1'b1 && !r_handshake) begin
        send = 1'b1;
      end else if (bursts.size() == 0) begin
        send = 1'b0;
      end else begin
        hold_allowed = 1'b1;
        remaining = 0;
        foreach (bursts[i]) begin
          remaining += beats_left(bursts[i]);
          if (drive_cycle + remaining > bursts[i].deadline_cycle) hold_allowed = 1'b0;
        end
        remaining = beats_left(bursts[0]);
        wanted = drive_cycle >= bursts[0].target_cycle - remaining + 1;
        send = drive_cycle > bursts[0].handshake_cycle &&
            (!hold_allowed || (wanted && !random_idle.chance(6)));

        // A held beat goes out in its own cycle, whatever the latency range says.
        index = bursts[0].first_beat + beat_index_t'(bursts[0].beats_done);
        if (hold_signal.exists(index)) begin
          given_cycle = hold_cycle(index);
          send = given_cycle >= 0 && drive_cycle >= given_cycle;
          if (send) begin
            if (drive_cycle > given_cycle) begin
              fail($sformatf(
                   "held beat %h given in cycle %0d, %0d cycles after its cycle %0d",
                   {
                     index, BEAT_SHIFT'(0)
                   },
                   drive_cycle,
                   drive_cycle - given_cycle,
                   given_cycle
                   ));
            end
            hold_signal.delete(index);
            held_beats_sent++;
          end
        end
      end

      if (rvalid === 1'b1 && !r_handshake) begin
        rvalid <= 1'b1;
      end else if (send) begin
        index = bursts[0].first_beat + beat_index_t'(bursts[0].beats_done);
        rvalid <= 1'b1;
        rid <= bursts[0].id;
        rdata <= beat_data(index);
        rresp <= beat_resp(index);
        rlast <= bursts[0].beats_done == int'(bursts[0].len);
      end else begin
        rvalid <= 1'b0;
        rid <= AXI_ID_W'(random_idle.next());
        rdata <= {random_idle.next(), random_idle.next()};
        rresp <= 2'(random_idle.next());
        rlast <= 1'(random_idle.next());
      end
    end
  end

  function automatic void report();
    string text;
    text = $sformatf(
        "axi memory: %0d bursts, %0d beats (%0d with an error response), ",
        bursts_taken,
        beats_sent,
        error_beats_sent
    );
    text = {
      text,
      $sformatf(
          "latency %0d to %0d cycles, contract %0d to %0d",
          latency_seen_min,
          latency_seen_max,
          latency_min,
          latency_max
      )
    };
    $display("%s", text);
    if (held_beats_sent > 0) $display("axi memory: %0d held beats given", held_beats_sent);
    foreach (hold_signal[index]) begin
      fail($sformatf("held beat %h was never given", {index, BEAT_SHIFT'(0)}));
    end
    if (late_bursts > 0) begin
      $display("axi memory: %0d bursts ended past the latency range (RREADY was low)", late_bursts);
    end
  endfunction

endmodule
