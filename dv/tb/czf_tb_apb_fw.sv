module czf_tb_apb_fw
  import czf_pkg::*;
  import czf_tb_pkg::*;
(
    output logic                  reset_request,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic                  pready,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pslverr,
    input  logic                  irq,
    output logic                  done
);

  // COMMANDS
  typedef enum logic [4:0] {
    CMD_WRITE,
    CMD_WRITE_ERR,
    CMD_READ,
    CMD_READ_ERR,
    CMD_DOORBELL,
    CMD_DOORBELL_ERR,
    CMD_WAIT_IRQ,
    CMD_EXPECT_JOB_CYCLES,
    CMD_IDLE,
    CMD_SIGNAL,
    CMD_WAIT,
    CMD_RESET,
    CMD_EXPECT_JOB_CYCLES_SLOTS,
    CMD_READ_SLOTS,
    CMD_READ_SLOT_FLAG
  } command_kind_e;

  typedef struct packed {
    command_kind_e         kind;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    longint                count;  // cycles, or the expected job time
    int                    name;   // index into signal_names
    int                    line;
  } command_t;

  command_t command_list[$];
  string signal_names[$];
  int unsigned wait_counts[string];

  // THREAD STATE
  typedef enum logic [2:0] {
    FW_START,
    FW_RUN,
    FW_SETUP,
    FW_ACCESS,
    FW_IDLE,
    FW_WAIT_SIGNAL,
    FW_WAIT_IRQ,
    FW_RESET
  } thread_state_e;

  thread_state_e state = FW_START;
  int program_counter = 0;
  command_t current;
  longint resume_cycle;
  longint release_cycle;
  longint reset_start;
  longint wait_start;
  longint access_cycle;  // first cycle of the access phase
  int access_waits;
  int expected_waits;
  bit wait_flagged;

  // Recorded events
  longint doorbell_cycle = -1;
  longint irq_cycle = -1;
  longint irq_rise_cycle = -1;
  longint slot_delay = -1;
  logic irq_previous = 1'b0;

  // Statistics
  int unsigned transfers_done;
  int unsigned doorbells_done;
  int unsigned irqs_seen;
  int unsigned reset_probes;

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
    hex_t value[3];
    longint count;
    longint value_count;
    command_t command;

    reset_request = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    done = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_idle = new(seed, 1);

    if ($value$plusargs("case=%s", case_dir)) begin
      fd = open_case_file("firmware.txt");
      line_number = 0;
      forever begin
        if (!read_line(fd, text)) break;
        line_number++;
        line = clean_line(text);
        if (line.len() == 0) continue;
        words = split_words(line);
        command = '0;
        command.line = line_number;
        command.name = -1;
        ok = 1'b1;
        foreach (value[i]) value[i] = '0;
        count = 0;

        case (words[0])
          "write", "write_err": begin
            command.kind = (words[0] == "write") ? CMD_WRITE : CMD_WRITE_ERR;
            ok = words.size() == 3 && parse_hex(words[1], APB_ADDR_W, value[0]) &&
                parse_hex(words[2], APB_DATA_W, value[1]);
          end
          "read": begin
            command.kind = CMD_READ;
            ok = words.size() == 4 && parse_hex(words[1], APB_ADDR_W, value[0]) && parse_hex(
                words[2], APB_DATA_W, value[1]) && parse_hex(words[3], APB_DATA_W, value[2]);
          end
          "read_err": begin
            command.kind = CMD_READ_ERR;
            ok = words.size() == 2 && parse_hex(words[1], APB_ADDR_W, value[0]);
          end
          "doorbell", "doorbell_err": begin
            command.kind = (words[0] == "doorbell") ? CMD_DOORBELL : CMD_DOORBELL_ERR;
            value[0] = HEX_W'(REG_DOORBELL);
            value[1] = HEX_W'(1);
            ok = words.size() == 1;
          end
          "wait_irq", "expect_job_cycles", "idle", "reset": begin
            case (words[0])
              "wait_irq": command.kind = CMD_WAIT_IRQ;
              "expect_job_cycles": command.kind = CMD_EXPECT_JOB_CYCLES;
              "idle": command.kind = CMD_IDLE;
              default: command.kind = CMD_RESET;
            endcase
            ok = words.size() == 2 && parse_decimal(words[1], count);
            if (command.kind inside {CMD_WAIT_IRQ, CMD_RESET} && count < 1) ok = 1'b0;
          end
          "expect_job_cycles_slots": begin
            command.kind = CMD_EXPECT_JOB_CYCLES_SLOTS;
            ok = words.size() inside {3, 4} && parse_decimal(words[1], count) &&
                parse_decimal(words[2], value_count);
            value[1] = HEX_W'(value_count);
            value[2] = HEX_W'(1);  // fewest slots skipped
            if (ok && words.size() == 4) begin
              ok = parse_decimal(words[3], value_count);
              value[2] = HEX_W'(value_count);
            end
          end
          "read_slots": begin
            command.kind = CMD_READ_SLOTS;
            ok = words.size() == 4 && parse_hex(words[1], APB_ADDR_W, value[0]) &&
                parse_hex(words[2], APB_DATA_W, value[1]) && parse_decimal(words[3], count);
          end
          "read_slot_flag": begin
            command.kind = CMD_READ_SLOT_FLAG;
            ok = words.size() == 3 && parse_hex(words[1], APB_ADDR_W, value[0]) &&
                parse_hex(words[2], APB_DATA_W, value[2]);
          end
          "signal", "wait": begin
            command.kind = (words[0] == "signal") ? CMD_SIGNAL : CMD_WAIT;
            ok = words.size() == 2;
            if (ok) begin
              command.name = signal_names.size();
              signal_names.push_back(words[1]);
            end
          end
          default: ok = 1'b0;
        endcase

        if (!ok) begin
          file_error("firmware.txt", line_number, line);
          continue;
        end
        command.addr  = value[0][APB_ADDR_W-1:0];
        command.data  = value[1][APB_DATA_W-1:0];
        command.mask  = value[2][APB_DATA_W-1:0];
        command.count = count;
        command_list.push_back(command);
      end
      if (fd != 0) $fclose(fd);
    end
  end

  // HELPERS
  function automatic bit is_read(command_t command);
    return command.kind inside {CMD_READ, CMD_READ_ERR, CMD_READ_SLOTS, CMD_READ_SLOT_FLAG};
  endfunction

  // A read_err in the tone-map window is refused by a lock, every other one by the decode.
  function automatic int command_waits(command_t command);
    if (!is_read(command)) return APB_WRITE_WAITS;
    return read_waits(command.addr, command.kind == CMD_READ_ERR);
  endfunction

  function automatic string describe(command_t command);
    case (command.kind)
      CMD_WRITE: return $sformatf("line %0d write %h %h", command.line, command.addr, command.data);
      CMD_WRITE_ERR:
      return $sformatf("line %0d write_err %h %h", command.line, command.addr, command.data);
      CMD_READ:
      return $sformatf(
          "line %0d read %h %h %h", command.line, command.addr, command.data, command.mask
      );
      CMD_READ_ERR: return $sformatf("line %0d read_err %h", command.line, command.addr);
      CMD_DOORBELL: return $sformatf("line %0d doorbell", command.line);
      CMD_DOORBELL_ERR: return $sformatf("line %0d doorbell_err", command.line);
      default: return $sformatf("line %0d", command.line);
    endcase
  endfunction

  // Judges the transfer that has just completed.
  function automatic void complete_transfer();
    string what;
    what = {"firmware ", describe(current), $sformatf(" (access from cycle %0d)", access_cycle)};
    transfers_done++;
    if (!wait_flagged && access_waits != expected_waits) begin
      fail($sformatf("%s: %0d wait states, expected %0d", what, access_waits, expected_waits));
    end
    case (current.kind)
      CMD_WRITE: begin
        check(pslverr === 1'b0, $sformatf("%s: PSLVERR is %b, expected 0", what, pslverr));
      end
      CMD_WRITE_ERR: begin
        check(pslverr === 1'b1, $sformatf("%s: PSLVERR is %b, expected 1", what, pslverr));
      end
      CMD_READ_SLOTS: begin
        if (slot_delay < 0) begin
          fail($sformatf("%s: no RESULT_SLOT_DELAY read since the doorbell", what));
        end else begin
          check(
              pslverr === 1'b0 && longint'(prdata) == longint'(current.data) + current.count * slot_delay,
              $sformatf(
              "%s: PRDATA %0d PSLVERR %b, expected %0d + %0d * %0d",
              what,
              prdata,
              pslverr,
              current.data,
              current.count,
              slot_delay
              ));
        end
      end
      CMD_READ_SLOT_FLAG: begin
        if (slot_delay < 0) begin
          fail($sformatf("%s: no RESULT_SLOT_DELAY read since the doorbell", what));
        end else begin
          check(
              pslverr === 1'b0 && (prdata & current.mask) === ((slot_delay > 0) ? current.mask : '0),
              $sformatf(
              "%s: PRDATA %h PSLVERR %b, expected the bits %h %s with %0d slots skipped",
              what,
              prdata,
              pslverr,
              current.mask,
              (slot_delay > 0) ? "set" : "clear",
              slot_delay
              ));
        end
      end
      CMD_READ: begin
        if ((current.addr & ~APB_ADDR_W'(3)) == REG_RESULT_SLOT_DELAY && pslverr === 1'b0) begin
          slot_delay = longint'(prdata);
        end
        check(pslverr === 1'b0 && (prdata & current.mask) === current.data, $sformatf(
              "%s: PRDATA %h PSLVERR %b, expected (PRDATA & %h) = %h and PSLVERR 0",
              what,
              prdata,
              pslverr,
              current.mask,
              current.data
              ));
      end
      CMD_READ_ERR: begin
        check(pslverr === 1'b1 && prdata === '0, $sformatf(
              "%s: PRDATA %h PSLVERR %b, expected PSLVERR 1 with PRDATA 0", what, prdata, pslverr));
      end
      CMD_DOORBELL: begin
        check(pslverr === 1'b0, $sformatf("%s: PSLVERR is %b, expected 0", what, pslverr));
        doorbell_cycle = access_cycle;
        slot_delay = -1;
        doorbells_done++;
      end
      CMD_DOORBELL_ERR: begin
        check(pslverr === 1'b1, $sformatf("%s: PSLVERR is %b, expected 1", what, pslverr));
      end
      default: ;
    endcase
  endfunction

  function automatic void late_transfer();
    string what;
    what = {"firmware ", describe(current), $sformatf(" (access from cycle %0d)", access_cycle)};
    fail($sformatf(
         "%s: no PREADY after %0d wait states, expected %0d", what, access_waits, expected_waits));
  endfunction

  task automatic start_transfer(command_t command);
    bit is_write;
    is_write = !is_read(command);
    current  = command;
    psel <= 1'b1;
    penable <= 1'b0;
    paddr <= command.addr;
    pwrite <= is_write;
    pwdata <= is_write ? command.data : APB_DATA_W'(random_idle.next());
    pstrb <= is_write ? 4'(random_idle.next()) : 4'b0000;
    pprot <= 3'(random_idle.next());
    state = FW_SETUP;
  endtask

  // Runs commands from the given cycle on until one of them takes a cycle.
  task automatic execute(longint at_cycle);
    command_t command;
    string name;
    while (state == FW_RUN) begin
      if (program_counter >= command_list.size()) begin
        done <= 1'b1;
        break;
      end
      command = command_list[program_counter];
      program_counter++;
      name = (command.name >= 0) ? signal_names[command.name] : "";
      case (command.kind)
        CMD_WRITE, CMD_WRITE_ERR, CMD_READ, CMD_READ_ERR, CMD_READ_SLOTS, CMD_READ_SLOT_FLAG, CMD_DOORBELL,
            CMD_DOORBELL_ERR: begin
          start_transfer(command);
        end
        CMD_IDLE: begin
          if (command.count > 0) begin
            resume_cycle = at_cycle + command.count;
            state = FW_IDLE;
          end
        end
        CMD_WAIT_IRQ: begin
          current = command;
          wait_start = at_cycle;
          state = FW_WAIT_IRQ;
        end
        CMD_EXPECT_JOB_CYCLES: begin
          if (doorbell_cycle < 0 || irq_cycle < 0) begin
            fail($sformatf(
                 "firmware line %0d expect_job_cycles %0d: no doorbell or irq recorded",
                 command.line,
                 command.count
                 ));
          end else begin
            check(irq_cycle - doorbell_cycle == command.count, $sformatf(
                  {
                    "firmware line %0d expect_job_cycles %0d: ",
                    "doorbell at %0d, irq at %0d, %0d cycles"
                  },
                  command.line,
                  command.count,
                  doorbell_cycle,
                  irq_cycle,
                  irq_cycle - doorbell_cycle
                  ));
          end
        end
        CMD_EXPECT_JOB_CYCLES_SLOTS: begin
          if (doorbell_cycle < 0 || irq_cycle < 0 || slot_delay < 0) begin
            fail($sformatf(
                 "firmware line %0d expect_job_cycles_slots: no doorbell, irq or slot count",
                 command.line
                 ));
          end else begin
            check(
                slot_delay >= longint'(command.mask) &&
                  irq_cycle - doorbell_cycle == command.count + longint'(command.data) * slot_delay,
                $sformatf(
                "firmware line %0d expect_job_cycles_slots %0d %0d: %0d cycles with %0d slots skipped",
                command.line,
                command.count,
                command.data,
                irq_cycle - doorbell_cycle,
                slot_delay
                ));
          end
        end
        CMD_SIGNAL: raise_signal(name, at_cycle);
        CMD_WAIT: begin
          if (!wait_counts.exists(name)) wait_counts[name] = 0;
          if (signal_released(name, wait_counts[name], at_cycle)) begin
            wait_counts[name]++;
          end else begin
            current = command;
            state   = FW_WAIT_SIGNAL;
          end
        end
        CMD_RESET: begin
          current = command;
          reset_start = at_cycle;
          reset_request <= 1'b1;
          release_cycle = at_cycle + command.count;
          resume_cycle = at_cycle + command.count + 1;
          state = FW_RESET;
        end
        default: ;
      endcase
    end
  endtask

  // THREAD
  // The testbench calls step at every edge, with the cycle that ends, and then
  // wake until neither thread moves, so a signal raised by the other thread
  // in the same edge releases a wait whatever the order of the calls.
  task automatic step(longint sample_cycle);
    bit probe;
    if (irq === 1'b1 && irq_previous !== 1'b1) irq_rise_cycle = sample_cycle;
    irq_previous = irq;
    edge_step(sample_cycle, sample_cycle + 1, probe);
    void'(release_wait(sample_cycle + 1));
    proceed(sample_cycle + 1, probe);
  endtask

  task automatic wake(longint sample_cycle, output bit released);
    released = release_wait(sample_cycle + 1);
    if (released) proceed(sample_cycle + 1, 1'b0);
  endtask

  function automatic bit release_wait(longint drive_cycle);
    string name;
    if (state != FW_WAIT_SIGNAL) return 1'b0;
    name = signal_names[current.name];
    if (!signal_released(name, wait_counts[name], drive_cycle)) return 1'b0;
    wait_counts[name]++;
    state = FW_RUN;
    return 1'b1;
  endfunction

  task automatic proceed(longint drive_cycle, bit probe);
    if (state == FW_RUN) execute(drive_cycle);
    if (!(state inside {FW_SETUP, FW_ACCESS}) && !probe) begin
      psel <= 1'b0;
      penable <= 1'b0;
      paddr <= APB_ADDR_W'(random_idle.next());
      pwrite <= 1'(random_idle.next());
      pwdata <= APB_DATA_W'(random_idle.next());
      pstrb <= 4'(random_idle.next());
      pprot <= 3'(random_idle.next());
    end
  endtask

  // Advances the transfer, idle, reset or irq wait in progress by one cycle.
  task automatic edge_step(longint sample_cycle, longint drive_cycle, output bit probe);
    probe = 1'b0;
    case (state)
      FW_START: if (drive_cycle >= FIRST_CYCLE_OUT_OF_RESET - 1) state = FW_RUN;
      FW_SETUP: begin
        penable <= 1'b1;
        access_cycle = drive_cycle;
        access_waits = 0;
        expected_waits = command_waits(current);
        wait_flagged = 1'b0;
        state = FW_ACCESS;
      end
      // The transfer is held until PREADY whatever its count, so a late PREADY
      // is reported once here and the transfer is still judged.
      FW_ACCESS: begin
        if (pready === 1'b1) begin
          complete_transfer();
          state = FW_RUN;
        end else begin
          access_waits++;
          if (!wait_flagged && access_waits > expected_waits) begin
            late_transfer();
            wait_flagged = 1'b1;
          end
        end
      end
      FW_IDLE:  if (drive_cycle >= resume_cycle) state = FW_RUN;
      // A reset of two cycles or more holds a read of ID in its access phase
      // while the block is in reset, and withdraws it before the block leaves
      // reset, so a PREADY given in reset is seen.
      FW_RESET: begin
        if (drive_cycle == release_cycle) reset_request <= 1'b0;
        if (drive_cycle >= resume_cycle) begin
          state = FW_RUN;
        end else if (current.count >= 2) begin
          probe = 1'b1;
          psel <= 1'b1;
          penable <= drive_cycle >= reset_start + 2;
          paddr <= REG_ID;
          pwrite <= 1'b0;
          pstrb <= 4'b0000;
          if (drive_cycle == reset_start + 2) reset_probes++;
        end
      end
      FW_WAIT_IRQ: begin
        if (irq === 1'b1) begin
          irq_cycle = irq_rise_cycle;
          irqs_seen++;
          pass();
          state = FW_RUN;
        end else if (sample_cycle - wait_start + 1 >= current.count) begin
          fail($sformatf(
               "firmware line %0d wait_irq %0d: no irq from cycle %0d",
               current.line,
               current.count,
               wait_start
               ));
          state = FW_RUN;
        end
      end
      default:  ;
    endcase
  endtask

  function automatic void report();
    string text;
    text = $sformatf(
        "firmware: %0d of %0d commands run, %0d APB transfers, %0d doorbells, ",
        program_counter,
        command_list.size(),
        transfers_done,
        doorbells_done
    );
    text = {text, $sformatf("%0d irq waits, %0d reads held over a reset", irqs_seen, reset_probes)};
    $display("%s", text);
  endfunction

endmodule
