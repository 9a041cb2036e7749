package czf_tb_pkg;
  import czf_pkg::*;

  // TIMING
  localparam int RESET_LAG = 2;  // rst_n to the units' own reset registers
  localparam int INITIAL_RESET_CYCLES = 8;
  localparam longint FIRST_CYCLE_OUT_OF_RESET =
      longint'(INITIAL_RESET_CYCLES) + longint'(RESET_LAG);
  localparam logic [TSF_W-1:0] TSF_START = 64'h0000_0000_ffff_f000;
  localparam int APB_WRITE_WAITS = 0;
  localparam int APB_READ_WAITS = 1;  // register, unmapped address or locked tone-map slot
  localparam int APB_TABLE_READ_WAITS = 3;  // descriptor entry or unlocked tone-map slot
  localparam int MESSAGE_LIMIT = 40;
  localparam int HEX_W = AXIS_OUT_DATA_W;  // widest hex field of a case file, an output tone

  typedef logic [HEX_W-1:0] hex_t;

  // AXI CONTRACT
  localparam int AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int AXI_SIZE_BEAT = 4;  // log2 of the beat bytes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_VALUE = 4'b0011;
  localparam int AXI_LATENCY_MIN_DEFAULT = 1;
  localparam int AXI_LATENCY_MAX_DEFAULT = 256;
  localparam int AXI_ARREADY_DELAY_DEFAULT = 4;

  // APB WINDOWS
  function automatic bit in_descriptor_window(logic [APB_ADDR_W-1:0] address);
    return (address >= DESC_WINDOW_BASE && address < DESC_WINDOW_BASE + APB_ADDR_W'(NLAYOUT * 128))
        || (address >= DESC_WINDOW_HI_BASE
        && address < DESC_WINDOW_HI_BASE + APB_ADDR_W'(NLAYOUT * 128));
  endfunction

  function automatic bit in_tone_map_window(logic [APB_ADDR_W-1:0] address);
    return address >= TMAP_WINDOW_BASE && address < TMAP_WINDOW_BASE + APB_ADDR_W'(NSLOT * 'h4000);
  endfunction

  // Wait states of a read from its address and PSLVERR. A tone-map read refused by a lock
  // takes the wait states of a register read.
  function automatic int read_waits(logic [APB_ADDR_W-1:0] address, logic refused);
    if (in_descriptor_window(address)) return APB_TABLE_READ_WAITS;
    if (in_tone_map_window(address) && !refused) return APB_TABLE_READ_WAITS;
    return APB_READ_WAITS;
  endfunction

  // RESULTS
  longint current_cycle;
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned messages_printed;
  bit files_ok = 1'b1;

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail_in_cycle(longint at_cycle, string message);
    checks_failed++;
    if (messages_printed < MESSAGE_LIMIT) begin
      $display("FAIL cycle %0d: %s", at_cycle, message);
    end else if (messages_printed == MESSAGE_LIMIT) begin
      $display("FAIL further failures are counted but not printed");
    end
    messages_printed++;
  endfunction

  function automatic void fail(string message);
    fail_in_cycle(current_cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) pass();
    else fail(message);
  endfunction

  function automatic void note(string message);
    $display("NOTE cycle %0d: %s", current_cycle, message);
  endfunction

  // CASE FILES
  string case_dir;

  function automatic int open_case_file(string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) begin
      files_ok = 1'b0;
      fail($sformatf("missing case file %s/%s", case_dir, name));
    end
    return fd;
  endfunction

  function automatic bit read_line(int fd, output string text);
    text = "";
    if (fd == 0) return 1'b0;
    return $fgets(text, fd) != 0;
  endfunction

  function automatic void file_error(string name, int line_number, string text);
    files_ok = 1'b0;
    fail($sformatf("%s line %0d: cannot read \"%s\"", name, line_number, text));
  endfunction

  // Drops the comment, the line end and surrounding blanks.
  function automatic string clean_line(string text);
    int first;
    int last;
    last = text.len() - 1;
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) == "#") begin
        last = i - 1;
        break;
      end
    end
    while (last >= 0 && is_blank(text.getc(last))) last--;
    first = 0;
    while (first <= last && is_blank(text.getc(first))) first++;
    if (first > last) return "";
    return text.substr(first, last);
  endfunction

  // Space, tab, line feed and carriage return, by code because the standard
  // has no escape for a carriage return.
  function automatic bit is_blank(byte character);
    return character inside {8'd32, 8'd9, 8'd10, 8'd13};
  endfunction

  typedef string words_t[$];

  function automatic words_t split_words(string text);
    words_t words;
    int start;
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || is_blank(text.getc(i))) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
    return words;
  endfunction

  // Hex without prefix, refused when it does not fit in width bits.
  function automatic bit parse_hex(string word, int width, output hex_t value);
    byte character;
    logic [3:0] digit;
    value = '0;
    if (word.len() == 0) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      character = word.getc(i);
      if (character >= "0" && character <= "9") digit = 4'(character - "0");
      else if (character >= "a" && character <= "f") digit = 4'(character - "a" + 8'd10);
      else if (character >= "A" && character <= "F") digit = 4'(character - "A" + 8'd10);
      else return 1'b0;
      if (value[HEX_W-1-:4] != 0) return 1'b0;
      value = {value[HEX_W-5:0], digit};
    end
    if (width < HEX_W && (value >> width) != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit parse_decimal(string word, output longint value);
    byte character;
    byte digit;
    value = 0;
    if (word.len() == 0 || word.len() > 18) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      character = word.getc(i);
      if (character < "0" || character > "9") return 1'b0;
      digit = character - "0";
      value = value * 10 + longint'(digit);
    end
    return 1'b1;
  endfunction

  // SIGNALS BETWEEN THREADS
  // The k-th wait on a name is released by the k-th signal of that name, in
  // the cycle of the signal.
  longint signal_stamps[string][$];

  function automatic void raise_signal(string name, longint at_cycle);
    signal_stamps[name].push_back(at_cycle);
  endfunction

  function automatic bit signal_released(string name, int unsigned count, longint at_cycle);
    if (!signal_stamps.exists(name)) return 1'b0;
    if (signal_stamps[name].size() <= count) return 1'b0;
    return signal_stamps[name][count] <= at_cycle;
  endfunction

  // RANDOM STREAMS
  // Own generator (splitmix64), so a seed gives the same run in every simulator.
  class czf_tb_random;
    local logic [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'(seed), 32'(stream)} ^ 64'h5851_f42d_4c95_7f2d;
      void'(next());
    endfunction

    function logic [63:0] next();
      logic [63:0] mixed;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
      return mixed ^ (mixed >> 31);
    endfunction

    // Uniform over low..high, both included.
    function int unsigned range(int unsigned low, int unsigned high);
      logic [63:0] span;
      if (high <= low) return low;
      span = 64'(high - low) + 64'd1;
      return low + int'(next() % span);
    endfunction

    function bit chance(int unsigned one_in);
      return range(1, one_in) == 1;
    endfunction

    function logic [255:0] bits256();
      return {next(), next(), next(), next()};
    endfunction
  endclass

endpackage
