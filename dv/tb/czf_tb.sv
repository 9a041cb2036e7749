module czf_tb;
  import czf_pkg::*;
  import czf_tb_pkg::*;

  localparam longint MAX_CYCLES_DEFAULT = 5_000_000;
  localparam int DRAIN_CYCLES = TONE_LAT + TXV_LAT + 4;

  // CLOCK, RESET AND TSF
  logic clk;
  longint cycle;
  logic reset_request;
  logic rst_n;
  logic in_reset;
  logic [TSF_W-1:0] tsf = TSF_START;  // never reset

  czf_tb_clock_reset #(
      .RESET_LAG(RESET_LAG)
  ) u_clock_reset (
      .reset_cycles (INITIAL_RESET_CYCLES),
      .reset_request(reset_request),
      .clk          (clk),
      .cycle        (cycle),
      .rst_n        (rst_n),
      .in_reset     (in_reset)
  );

  always @(posedge clk) tsf <= tsf + 1'b1;

  always @(cycle) current_cycle = cycle;

  // PORTS
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;

  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic s_axis_tvalid;
  logic [AXIS_DATA_W-1:0] s_axis_tdata;
  logic [AXIS_USER_W-1:0] s_axis_tuser;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic [AXIS_OUT_DATA_W-1:0] m_axis_tdata;
  logic [AXIS_USER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;

  logic txv_valid;
  logic txv_bank;
  logic [2:0] txv_nfft;
  logic [NANT-1:0] txv_ant_mask;
  logic [COUNT8_W-1:0] txv_users;
  logic [3*NUSER-1:0] txv_user;
  logic [3*NUSER-1:0] txv_nss;
  logic txv_resp_valid;
  logic txv_resp_accept;
  logic [2:0] txv_resp_code;

  logic irq;
  logic firmware_done;
  logic mac_done;

  // DESIGN
  czf_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .txv_valid      (txv_valid),
      .txv_bank       (txv_bank),
      .txv_nfft       (txv_nfft),
      .txv_ant_mask   (txv_ant_mask),
      .txv_users      (txv_users),
      .txv_user       (txv_user),
      .txv_nss        (txv_nss),
      .txv_resp_valid (txv_resp_valid),
      .txv_resp_accept(txv_resp_accept),
      .txv_resp_code  (txv_resp_code),
      .tsf            (tsf),
      .irq            (irq)
  );

  bind czf_top czf_tb_port_chk u_tb_port_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rready   (m_axi_rready),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .txv_resp_valid (txv_resp_valid),
      .txv_resp_accept(txv_resp_accept),
      .txv_resp_code  (txv_resp_code),
      .irq            (irq)
  );

  // MODELS
  czf_tb_apb_fw u_firmware (
      .reset_request(reset_request),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq),
      .done         (firmware_done)
  );

  czf_tb_axi_mem u_memory (
      .clk     (clk),
      .cycle   (cycle),
      .in_reset(in_reset),
      .arid    (m_axi_arid),
      .araddr  (m_axi_araddr),
      .arlen   (m_axi_arlen),
      .arvalid (m_axi_arvalid),
      .arready (m_axi_arready),
      .rid     (m_axi_rid),
      .rdata   (m_axi_rdata),
      .rresp   (m_axi_rresp),
      .rlast   (m_axi_rlast),
      .rvalid  (m_axi_rvalid),
      .rready  (m_axi_rready)
  );

  czf_tb_mac u_mac (
      .in_reset       (in_reset),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .txv_valid      (txv_valid),
      .txv_bank       (txv_bank),
      .txv_nfft       (txv_nfft),
      .txv_ant_mask   (txv_ant_mask),
      .txv_users      (txv_users),
      .txv_user       (txv_user),
      .txv_nss        (txv_nss),
      .txv_resp_valid (txv_resp_valid),
      .txv_resp_accept(txv_resp_accept),
      .txv_resp_code  (txv_resp_code),
      .done           (mac_done)
  );

  czf_tb_ifft_sink u_sink (
      .clk          (clk),
      .cycle        (cycle),
      .in_reset     (in_reset),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // THREADS
  // Both threads step from one process, so a signal raised by either one
  // releases the other in the same cycle whatever the order of the calls.
  always @(posedge clk) begin : threads
    bit firmware_released;
    bit mac_released;
    u_firmware.step(cycle);
    u_mac.step(cycle);
    do begin
      u_firmware.wake(cycle, firmware_released);
      u_mac.wake(cycle, mac_released);
    end while (firmware_released || mac_released);
  end

  // RUN CONTROL
  longint max_cycles;
  longint end_cycle = -1;
  int unsigned seed;

  initial begin : start
    int fd;
    string text;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES_DEFAULT;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_dir)) begin
      files_ok = 1'b0;
      fail("no case folder given (+case=DIR)");
    end else begin
      fd = open_case_file("case.txt");
      while (read_line(fd, text)) $write("case: %s", text);
      if (fd != 0) $fclose(fd);
      $display("case: folder %s, testbench seed %0d", case_dir, seed);
    end
  end

  // String literals of different lengths in one conditional are padded, so the
  // words are chosen here.
  function automatic string yes_no(logic value);
    string text;
    if (value === 1'b1) text = "yes";
    else text = "no";
    return text;
  endfunction

  task automatic finish_run();
    u_firmware.report();
    u_mac.report();
    u_sink.report();
    u_memory.report();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $stop;
    $finish;
  endtask

  always @(posedge clk) begin : control
    string firmware_state;
    string mac_state;
    if (cycle == 0) begin
      if (files_ok && u_mac.tone_lines != u_sink.expect_lines()) begin
        fail($sformatf(
             "tones.txt has %0d tone lines and expect.txt %0d lines",
             u_mac.tone_lines,
             u_sink.expect_lines()
             ));
        files_ok = 1'b0;
      end
      if (!files_ok) finish_run();
    end

    if (firmware_done && mac_done && end_cycle < 0) end_cycle = cycle + longint'(DRAIN_CYCLES);
    if (end_cycle >= 0 && cycle >= end_cycle) finish_run();

    if (cycle >= max_cycles) begin
      firmware_state = yes_no(firmware_done);
      mac_state = yes_no(mac_done);
      fail($sformatf(
           "watchdog: run not finished after %0d cycles (firmware done %s, mac done %s)",
           max_cycles,
           firmware_state,
           mac_state
           ));
      finish_run();
    end
  end

  // RESET LOG
  // Shows which ports a case used in the first cycle out of each reset.
  longint reset_low_cycle = 0;
  logic   rst_n_previous = 1'b0;
  logic   in_reset_previous = 1'b1;

  always @(posedge clk) begin : reset_log
    string apb;
    string vector;
    string tone;
    if (rst_n === 1'b0 && rst_n_previous === 1'b1) reset_low_cycle = cycle;
    if (cycle >= longint'(RESET_LAG) && in_reset_previous && !in_reset) begin
      apb = yes_no(psel && penable);
      vector = yes_no(txv_valid);
      tone = yes_no(s_axis_tvalid);
      note($sformatf(
           {
             "reset from cycle %0d, first cycle out of reset %0d: ",
             "APB access %s, TX vector %s, tone %s"
           },
           reset_low_cycle,
           cycle,
           apb,
           vector,
           tone
           ));
    end
    rst_n_previous = rst_n;
    in_reset_previous = in_reset;
  end

endmodule
