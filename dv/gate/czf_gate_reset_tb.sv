// Reset from unknown state: control outputs of czf_top low in reset and known after it.
module czf_gate_reset_tb;
  import czf_pkg::*;

  localparam int RESET_LAG = 2;  // rst_n to the units' own reset registers
  localparam int CHECK_CYCLES_DEFAULT = 200;

  int reset_cycles;
  int check_cycles;
  int unsigned checks_passed;
  int unsigned checks_failed;

  // CLOCK AND RESET
  logic clk;
  longint cycle;
  logic rst_n;
  logic in_reset;

  czf_tb_clock_reset #(
      .RESET_LAG(RESET_LAG)
  ) u_clock_reset (
      .reset_cycles (reset_cycles),
      .reset_request(1'b0),
      .clk          (clk),
      .cycle        (cycle),
      .rst_n        (rst_n),
      .in_reset     (in_reset)
  );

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
  logic [AXIS_DATA_W-1:0] m_axis_tdata;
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
  logic [TSF_W-1:0] tsf;
  logic irq;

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

  // STIMULUS
  // Every valid and select stays low, and the data inputs carry new random values each cycle, so
  // that an output can only be unknown through the design's own state.
  task automatic drive_idle();
    psel          = 1'b0;
    penable       = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rvalid  = 1'b0;
    s_axis_tvalid = 1'b0;
    txv_valid     = 1'b0;
    paddr         = APB_ADDR_W'($urandom);
    pwrite        = 1'($urandom);
    pwdata        = APB_DATA_W'($urandom);
    pstrb         = 4'($urandom);
    pprot         = 3'($urandom);
    m_axi_rid     = AXI_ID_W'($urandom);
    for (int word = 0; word < AXI_DATA_W / 32; word++) m_axi_rdata[word*32+:32] = $urandom;
    m_axi_rresp = 2'($urandom);
    m_axi_rlast = 1'($urandom);
    for (int word = 0; word < AXIS_DATA_W / 32; word++) s_axis_tdata[word*32+:32] = $urandom;
    s_axis_tuser = AXIS_USER_W'({$urandom, $urandom});
    s_axis_tlast = 1'($urandom);
    txv_bank = 1'($urandom);
    txv_nfft = 3'($urandom);
    txv_ant_mask = NANT'($urandom);
    txv_users = COUNT8_W'($urandom);
    txv_user = (3 * NUSER)'($urandom);
    txv_nss = (3 * NUSER)'($urandom);
  endtask

  // CHECKS
  // The outputs are sampled at the falling edge, after the rising edge has settled them.
  function automatic void check(string name, logic value, bit must_be_low);
    if ($isunknown(value)) begin
      checks_failed++;
      if (checks_failed <= 20) $display("FAIL cycle %0d: %s is %b", cycle, name, value);
    end else if (must_be_low && value) begin
      checks_failed++;
      if (checks_failed <= 20) $display("FAIL cycle %0d: %s is high in reset", cycle, name);
    end else begin
      checks_passed++;
    end
  endfunction

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = CHECK_CYCLES_DEFAULT;
    tsf = '0;
    drive_idle();
    forever begin
      @(negedge clk);
      // The internal reset is asserted from cycle RESET_LAG to cycle reset_cycles + RESET_LAG - 1.
      // The interface specification holds the handshake outputs low in that time, and irq from
      // the first cycle out of reset, when its register has taken the reset value.
      if (cycle >= RESET_LAG) begin
        check("pready", pready, in_reset);
        check("pslverr", pslverr, in_reset);
        check("m_axi_arvalid", m_axi_arvalid, in_reset);
        check("m_axi_rready", m_axi_rready, in_reset);
        check("txv_resp_valid", txv_resp_valid, in_reset);
        check("m_axis_tvalid", m_axis_tvalid, in_reset);
        if (!in_reset) check("irq", irq, 1'b0);
      end
      if (cycle >= reset_cycles + RESET_LAG + check_cycles) break;
      @(posedge clk);
      #1;
      tsf = tsf + 1'b1;
      drive_idle();
    end
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $error("control outputs unknown or high in reset");
    $finish;
  end

endmodule
