module czf_tb_mac
  import czf_pkg::*;
  import czf_tb_pkg::*;
(
    input  logic                   in_reset,
    output logic                   s_axis_tvalid,
    output logic [AXIS_DATA_W-1:0] s_axis_tdata,
    output logic [AXIS_USER_W-1:0] s_axis_tuser,
    output logic                   s_axis_tlast,
    output logic                   txv_valid,
    output logic                   txv_bank,
    output logic [            2:0] txv_nfft,
    output logic [       NANT-1:0] txv_ant_mask,
    output logic [   COUNT8_W-1:0] txv_users,
    output logic [    3*NUSER-1:0] txv_user,
    output logic [    3*NUSER-1:0] txv_nss,
    input  logic                   txv_resp_valid,
    input  logic                   txv_resp_accept,
    input  logic [            2:0] txv_resp_code,
    output logic                   done
);

  // LINES
  typedef enum logic [2:0] {
    LINE_TONE,
    LINE_IDLE,
    LINE_TXV,
    LINE_SIGNAL,
    LINE_WAIT
  } line_kind_e;

  typedef struct packed {
    logic                bank;
    logic [2:0]          nfft;
    logic [NANT-1:0]     ant_mask;
    logic [COUNT8_W-1:0] users;
    logic [3*NUSER-1:0]  user;
    logic [3*NUSER-1:0]  nss;
    logic                accept;
    logic [2:0]          code;
  } txv_line_t;

  typedef struct packed {
    line_kind_e             kind;
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_USER_W-1:0] tuser;
    logic                   tlast;
    longint                 count;
    txv_line_t              txv;
    int                     name;
    int                     line;
  } tone_line_t;

  typedef struct packed {
    longint    cycle;
    txv_line_t txv;
    int        line;
    logic      dropped;
  } response_t;

  // bank, FFT code, antenna mask, users, user map, streams, accept, code
  localparam int TXV_FIELD_WIDTHS[8] = '{1, 3, NANT, COUNT8_W, 3 * NUSER, 3 * NUSER, 1, 3};

  tone_line_t line_list[$];
  string signal_names[$];
  int unsigned wait_counts[string];
  int unsigned tone_lines;

  // THREAD STATE
  typedef enum logic [2:0] {
    MAC_START,
    MAC_RUN,
    MAC_IDLE,
    MAC_WAIT_SIGNAL,
    MAC_DONE
  } thread_state_e;

  thread_state_e state = MAC_START;
  int program_counter = 0;
  tone_line_t current;
  longint resume_cycle;
  bit txv_latched;
  tone_line_t latched;
  response_t responses[$];

  // Statistics
  int unsigned tones_sent;
  int unsigned vectors_sent;
  int unsigned responses_checked;
  int unsigned vectors_dropped;

  czf_tb_random random_idle;

  // LOAD
  initial begin : load
    int fd;
    int line_number;
    int unsigned seed;
    bit ok;
    bit pending_txv;
    string text;
    string line;
    words_t words;
    hex_t value[8];
    longint count;
    tone_line_t entry;

    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    txv_valid = 1'b0;
    txv_bank = 1'b0;
    txv_nfft = '0;
    txv_ant_mask = '0;
    txv_users = '0;
    txv_user = '0;
    txv_nss = '0;
    done = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_idle = new(seed, 2);

    if ($value$plusargs("case=%s", case_dir)) begin
      fd = open_case_file("tones.txt");
      line_number = 0;
      pending_txv = 1'b0;
      forever begin
        if (!read_line(fd, text)) break;
        line_number++;
        line = clean_line(text);
        if (line.len() == 0) continue;
        words = split_words(line);
        entry = '0;
        entry.line = line_number;
        entry.name = -1;
        ok = 1'b1;
        count = 0;

        case (words[0])
          "tone": begin
            entry.kind = LINE_TONE;
            ok = words.size() == 4 && parse_hex(words[1], AXIS_DATA_W, value[0]) &&
                parse_hex(words[2], AXIS_USER_W, value[1]) && parse_hex(words[3], 1, value[2]);
            entry.tdata = value[0][AXIS_DATA_W-1:0];
            entry.tuser = value[1][AXIS_USER_W-1:0];
            entry.tlast = value[2][0];
            pending_txv = 1'b0;
            if (ok) tone_lines++;
          end
          "idle": begin
            entry.kind = LINE_IDLE;
            ok = words.size() == 2 && parse_decimal(words[1], count);
            entry.count = count;
            if (count > 0) pending_txv = 1'b0;
          end
          "txv": begin
            entry.kind = LINE_TXV;
            ok = words.size() == 9 && !pending_txv;
            foreach (value[i]) begin
              if (ok) ok = parse_hex(words[i+1], TXV_FIELD_WIDTHS[i], value[i]);
            end
            entry.txv.bank = value[0][0];
            entry.txv.nfft = value[1][2:0];
            entry.txv.ant_mask = value[2][NANT-1:0];
            entry.txv.users = value[3][COUNT8_W-1:0];
            entry.txv.user = value[4][3*NUSER-1:0];
            entry.txv.nss = value[5][3*NUSER-1:0];
            entry.txv.accept = value[6][0];
            entry.txv.code = value[7][2:0];
            pending_txv = 1'b1;
          end
          "signal", "wait": begin
            entry.kind = (words[0] == "signal") ? LINE_SIGNAL : LINE_WAIT;
            ok = words.size() == 2;
            if (ok) begin
              entry.name = signal_names.size();
              signal_names.push_back(words[1]);
            end
          end
          default: ok = 1'b0;
        endcase

        if (!ok) begin
          file_error("tones.txt", line_number, line);
          continue;
        end
        line_list.push_back(entry);
      end
      if (fd != 0) $fclose(fd);
    end
  end

  // THREAD
  // Runs lines from the given cycle on until one of them takes a cycle.
  // Returns whether a tone is presented in that cycle.
  function automatic bit execute(longint at_cycle);
    tone_line_t entry;
    string name;
    while (state == MAC_RUN) begin
      if (program_counter >= line_list.size()) begin
        state = MAC_DONE;
        break;
      end
      entry = line_list[program_counter];
      program_counter++;
      name = (entry.name >= 0) ? signal_names[entry.name] : "";
      case (entry.kind)
        LINE_TONE: begin
          current = entry;
          return 1'b1;
        end
        LINE_IDLE: begin
          if (entry.count > 0) begin
            resume_cycle = at_cycle + entry.count;
            state = MAC_IDLE;
          end
        end
        LINE_TXV: begin
          latched = entry;
          txv_latched = 1'b1;
        end
        LINE_SIGNAL: raise_signal(name, at_cycle);
        LINE_WAIT: begin
          if (!wait_counts.exists(name)) wait_counts[name] = 0;
          if (signal_released(name, wait_counts[name], at_cycle)) begin
            wait_counts[name]++;
          end else begin
            current = entry;
            state   = MAC_WAIT_SIGNAL;
          end
        end
        default: ;
      endcase
    end
    return 1'b0;
  endfunction

  // Judges txv_resp_* in the given cycle against the vector presented TXV_LAT
  // cycles earlier, which a reset in between takes away.
  function automatic void check_response(longint sample_cycle);
    response_t response;
    if (in_reset === 1'b1) begin
      foreach (responses[i]) responses[i].dropped = 1'b1;
    end
    if (responses.size() > 0 && responses[0].cycle + longint'(TXV_LAT) == sample_cycle) begin
      response = responses.pop_front();
      if (response.dropped) begin
        vectors_dropped++;
        if (in_reset !== 1'b1 && txv_resp_valid !== 1'b0) begin
          fail($sformatf(
               "tones line %0d txv from cycle %0d: response %b after a reset, expected none",
               response.line,
               response.cycle,
               txv_resp_valid
               ));
        end
      end else begin
        responses_checked++;
        check(
            txv_resp_valid === 1'b1 && txv_resp_accept === response.txv.accept &&
                  txv_resp_code === response.txv.code,
            $sformatf(
            {
              "tones line %0d txv from cycle %0d: response valid %b accept %b code %0d, ",
              "expected valid 1 accept %b code %0d"
            },
            response.line,
            response.cycle,
            txv_resp_valid,
            txv_resp_accept,
            txv_resp_code,
            response.txv.accept,
            response.txv.code
            ));
      end
    end else if (sample_cycle >= longint'(RESET_LAG) && in_reset !== 1'b1 &&
                 txv_resp_valid !== 1'b0) begin
      fail($sformatf(
           "txv_resp_valid is %b with no TX vector %0d cycles earlier", txv_resp_valid, TXV_LAT));
    end
  endfunction

  // The testbench calls step at every edge, with the cycle that ends, and then
  // wake until neither thread moves.
  task automatic step(longint sample_cycle);
    bit idle_continues;
    check_response(sample_cycle);
    idle_continues = 1'b0;
    case (state)
      MAC_START: if (sample_cycle + 1 >= FIRST_CYCLE_OUT_OF_RESET) state = MAC_RUN;
      MAC_IDLE: begin
        if (sample_cycle + 1 >= resume_cycle) state = MAC_RUN;
        else idle_continues = 1'b1;
      end
      default:   ;
    endcase
    void'(release_wait(sample_cycle + 1));
    proceed(sample_cycle + 1, idle_continues);
  endtask

  task automatic wake(longint sample_cycle, output bit released);
    released = release_wait(sample_cycle + 1);
    if (released) proceed(sample_cycle + 1, 1'b0);
  endtask

  function automatic bit release_wait(longint drive_cycle);
    string name;
    if (state != MAC_WAIT_SIGNAL) return 1'b0;
    name = signal_names[current.name];
    if (!signal_released(name, wait_counts[name], drive_cycle)) return 1'b0;
    wait_counts[name]++;
    state = MAC_RUN;
    return 1'b1;
  endfunction

  task automatic proceed(longint drive_cycle, bit idle_continues);
    bit tone_now;
    bit cycle_taken;
    tone_now = 1'b0;
    cycle_taken = idle_continues;
    if (state == MAC_RUN) begin
      tone_now = execute(drive_cycle);
      cycle_taken = tone_now || state == MAC_IDLE;
    end
    // A vector left at the end of the file still goes out, in a cycle of its own.
    if (state == MAC_DONE && txv_latched) cycle_taken = 1'b1;

    // Tone
    if (tone_now) begin
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= current.tdata;
      s_axis_tuser  <= current.tuser;
      s_axis_tlast  <= current.tlast;
      tones_sent++;
    end else begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata  <= random_idle.bits256();
      s_axis_tuser  <= AXIS_USER_W'(random_idle.next());
      s_axis_tlast  <= 1'(random_idle.next());
    end

    // TX vector
    if (cycle_taken && txv_latched) begin
      txv_valid <= 1'b1;
      txv_bank <= latched.txv.bank;
      txv_nfft <= latched.txv.nfft;
      txv_ant_mask <= latched.txv.ant_mask;
      txv_users <= latched.txv.users;
      txv_user <= latched.txv.user;
      txv_nss <= latched.txv.nss;
      responses.push_back('{cycle: drive_cycle, txv: latched.txv, line: latched.line,
                          dropped: 1'b0});
      txv_latched = 1'b0;
      vectors_sent++;
    end else begin
      txv_valid <= 1'b0;
      txv_bank <= 1'(random_idle.next());
      txv_nfft <= 3'(random_idle.next());
      txv_ant_mask <= NANT'(random_idle.next());
      txv_users <= COUNT8_W'(random_idle.next());
      txv_user <= (3 * NUSER)'(random_idle.next());
      txv_nss <= (3 * NUSER)'(random_idle.next());
    end

    if (state == MAC_DONE && !txv_latched) done <= 1'b1;
  endtask

  function automatic void report();
    string text;
    text = $sformatf(
        "mac: %0d of %0d lines run, %0d tones, %0d TX vectors, ",
        program_counter,
        line_list.size(),
        tones_sent,
        vectors_sent
    );
    text = {
      text,
      $sformatf("%0d responses checked, %0d dropped by reset", responses_checked, vectors_dropped)
    };
    $display("%s", text);
  endfunction

endmodule
