module czf_tb_port_chk
  import czf_pkg::*;
  import czf_tb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [     APB_ADDR_W-1:0] paddr,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic [     APB_DATA_W-1:0] pwdata,
    input logic [                3:0] pstrb,
    input logic [                2:0] pprot,
    input logic                       pready,
    input logic [     APB_DATA_W-1:0] prdata,
    input logic                       pslverr,
    input logic [       AXI_ID_W-1:0] m_axi_arid,
    input logic [     AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                7:0] m_axi_arlen,
    input logic [                2:0] m_axi_arsize,
    input logic [                1:0] m_axi_arburst,
    input logic [                3:0] m_axi_arcache,
    input logic [                2:0] m_axi_arprot,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic                       m_axi_rready,
    input logic                       m_axis_tvalid,
    input logic [AXIS_OUT_DATA_W-1:0] m_axis_tdata,
    input logic [    AXIS_USER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tlast,
    input logic                       txv_resp_valid,
    input logic                       txv_resp_accept,
    input logic [                2:0] txv_resp_code,
    input logic                       irq
);

  // RESET VIEW
  // Mirrors the block's two reset registers, so in_reset is high in exactly
  // the cycles in which the units are held in reset.
  logic reset_stage1 = 1'b0;
  logic reset_stage2 = 1'b0;
  int   cycles_seen = 0;

  always @(posedge clk) begin
    reset_stage1 <= rst_n;
    reset_stage2 <= reset_stage1;
    if (cycles_seen < RESET_LAG) cycles_seen <= cycles_seen + 1;
  end

  wire known = cycles_seen >= RESET_LAG;
  wire in_reset = known && reset_stage2 !== 1'b1;
  wire running = known && reset_stage2 === 1'b1;

  function automatic bit crosses_4k(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len);
    logic [AXI_ADDR_W:0] last_byte;
    last_byte = {1'b0, addr[AXI_ADDR_W-1:4], 4'b0000} + ((AXI_ADDR_W + 1)'(len) << 4) + 'hf;
    return last_byte[AXI_ADDR_W:12] != {1'b0, addr[AXI_ADDR_W-1:12]};
  endfunction

  // Action blocks may run after the cycle counter has moved on, so the cycle
  // is taken as sampled at the edge.
  function automatic void reject(string message);
    fail_in_cycle($sampled(current_cycle), message);
  endfunction

  // Describes the read request that an assertion rejected.
  function automatic string ar_text();
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    addr  = $sampled(m_axi_araddr);
    len   = $sampled(m_axi_arlen);
    size  = $sampled(m_axi_arsize);
    burst = $sampled(m_axi_arburst);
    return $sformatf("read at %h, ARLEN %0d, ARSIZE %0d, ARBURST %0d", addr, len, size, burst);
  endfunction

  // KNOWN VALUES
  wire control_known = !$isunknown(
      {pready, m_axi_arvalid, m_axi_rready, txv_resp_valid, m_axis_tvalid, irq}
  );
  wire apb_end_known = !$isunknown(pslverr) && (pwrite || !$isunknown(prdata));
  wire ar_known = !$isunknown(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      }
  );
  wire txv_known = !$isunknown({txv_resp_accept, txv_resp_code});
  wire tone_known = !$isunknown({m_axis_tdata, m_axis_tuser, m_axis_tlast});

  a_control_known :
  assert property (@(posedge clk) running |-> control_known)
  else reject("a control output is unknown out of reset");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!running)
      psel && penable && pready |-> apb_end_known)
  else reject("PSLVERR or PRDATA unknown at the end of an APB transfer");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!running) m_axi_arvalid |-> ar_known)
  else reject("AR payload unknown while ARVALID is high");

  a_txv_known :
  assert property (@(posedge clk) disable iff (!running) txv_resp_valid |-> txv_known)
  else reject("TX-vector response fields unknown");

  a_tone_known :
  assert property (@(posedge clk) disable iff (!running) m_axis_tvalid |-> tone_known)
  else reject("m_axis payload unknown while m_axis_tvalid is high");

  // IN RESET
  a_reset_apb :
  assert property (@(posedge clk) in_reset |-> pready === 1'b0 && pslverr === 1'b0)
  else reject("in reset: PREADY or PSLVERR is not low");

  a_reset_arvalid :
  assert property (@(posedge clk) in_reset |-> m_axi_arvalid === 1'b0)
  else reject("in reset: ARVALID is not low");

  a_reset_rready :
  assert property (@(posedge clk) in_reset |-> m_axi_rready === 1'b0)
  else reject("in reset: RREADY is not low");

  a_reset_txv :
  assert property (@(posedge clk) in_reset |-> txv_resp_valid === 1'b0)
  else reject("in reset: txv_resp_valid is not low");

  a_reset_tone :
  assert property (@(posedge clk) in_reset |-> m_axis_tvalid === 1'b0)
  else reject("in reset: m_axis_tvalid is not low");

  // APB
  // Wait states of the transfer in its access phase, counted before the cycle. A transfer held
  // through a reset starts its access phase again in the first cycle out of reset.
  int access_waits = 0;

  always @(posedge clk) begin
    if (psel && penable && pready !== 1'b1 && !in_reset) access_waits <= access_waits + 1;
    else access_waits <= 0;
  end

  wire apb_access = psel && penable;
  wire apb_waiting = apb_access && pready !== 1'b1;
  wire apb_read_done = apb_access && !pwrite && pready === 1'b1;
  wire apb_read_data = apb_read_done && pslverr === 1'b0;
  localparam int APB_REQUEST_W = APB_ADDR_W + 1 + APB_DATA_W + 4 + 3;

  wire  [APB_REQUEST_W-1:0] apb_request = {paddr, pwrite, pwdata, pstrb, pprot};
  logic [APB_REQUEST_W-1:0] apb_request_last = '0;

  always @(posedge clk) apb_request_last <= apb_request;

  wire apb_held = apb_request === apb_request_last;

  // A tone-map read may take the longer count until PSLVERR shows that its slot was locked.
  int  read_waits_done;
  int  read_waits_most;

  always_comb begin
    read_waits_done = read_waits(paddr, pslverr);
    read_waits_most = read_waits(paddr, 1'b0);
  end

  // Describes the transfer that an assertion rejected.
  function automatic string apb_text();
    logic [APB_ADDR_W-1:0] address;
    logic error;
    int waits;
    string kind;
    address = $sampled(paddr);
    error   = $sampled(pslverr);
    waits   = $sampled(access_waits);
    if ($sampled(pwrite)) kind = "write";
    else kind = "read";
    return $sformatf(
        "%s of %h, PSLVERR %b, %0d wait states before this cycle", kind, address, error, waits
    );
  endfunction

  a_apb_error_data :
  assert property (@(posedge clk) disable iff (!running)
      psel && penable && pready && pslverr && !pwrite |-> prdata == '0)
  else reject("a read ends with PSLVERR and PRDATA not zero");

  a_apb_data_idle :
  assert property (@(posedge clk) disable iff (!known) !apb_read_data |-> prdata === '0)
  else reject("PRDATA is not zero in a cycle without a read completing without PSLVERR");

  a_apb_error_ready :
  assert property (@(posedge clk) disable iff (!running) pslverr === 1'b0 || pready === 1'b1)
  else reject("PSLVERR without PREADY");

  a_apb_write_waits :
  assert property (@(posedge clk) disable iff (!running) apb_access && pwrite |-> !apb_waiting)
  else reject({"wait state on a write: ", apb_text()});

  a_apb_read_waits :
  assert property (@(posedge clk) disable iff (!running)
      apb_read_done |-> access_waits == read_waits_done)
  else reject({"wrong number of wait states: ", apb_text()});

  a_apb_read_late :
  assert property (@(posedge clk) disable iff (!running)
      apb_waiting && !pwrite |-> access_waits < read_waits_most)
  else reject({"no PREADY within the wait states of the read: ", apb_text()});

  a_apb_setup_hold :
  assert property (@(posedge clk) disable iff (!running)
      psel && !penable |=> apb_access && apb_held)
  else reject("the access phase does not follow its setup phase with the same request");

  a_apb_wait_hold :
  assert property (@(posedge clk) disable iff (!running) apb_waiting |=> apb_access && apb_held)
  else reject("the request changed or was withdrawn before PREADY");

  // AXI READ ADDRESS
  a_arlen :
  assert property (@(posedge clk) disable iff (!running)
      m_axi_arvalid |-> m_axi_arlen < 8'(MAX_BURST))
  else reject({"ARLEN above 15: ", ar_text()});

  a_arsize :
  assert property (@(posedge clk) disable iff (!running)
      m_axi_arvalid |-> m_axi_arsize == 3'(AXI_SIZE_BEAT))
  else reject({"ARSIZE is not 16 bytes: ", ar_text()});

  a_arburst :
  assert property (@(posedge clk) disable iff (!running)
      m_axi_arvalid |-> m_axi_arburst == AXI_BURST_INCR)
  else reject({"ARBURST is not INCR: ", ar_text()});

  a_arid :
  assert property (@(posedge clk) disable iff (!running) m_axi_arvalid |-> m_axi_arid == '0)
  else reject({"ARID is not 0: ", ar_text()});

  a_arcache :
  assert property (@(posedge clk) disable iff (!running)
      m_axi_arvalid |-> m_axi_arcache == AXI_CACHE_VALUE)
  else reject({"ARCACHE is not 0011: ", ar_text()});

  a_arprot :
  assert property (@(posedge clk) disable iff (!running) m_axi_arvalid |-> m_axi_arprot == '0)
  else reject({"ARPROT is not 000: ", ar_text()});

  a_4k :
  assert property (@(posedge clk) disable iff (!running) m_axi_arvalid |-> !crosses_4k(
      m_axi_araddr, m_axi_arlen
  ))
  else reject({"burst crosses 4 KB: ", ar_text()});

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!running)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else reject("ARVALID or the AR payload changed before ARREADY");

  // TX VECTOR
  a_txv_code :
  assert property (@(posedge clk) disable iff (!running)
      txv_resp_valid |-> txv_resp_accept == (txv_resp_code == TXV_OK))
  else reject("TX-vector response accepted with a code other than OK, or refused with OK");

endmodule
