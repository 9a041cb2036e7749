// Assertions on the tone product: fixed latency, pass-through of TUSER and TLAST, and the masks.
module czf_tone_check
  import czf_pkg::*;
#(
    parameter int STAGES = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                       tone_valid,
    input logic [    AXIS_USER_W-1:0] tone_user,
    input logic                       tone_last,
    input logic                       tone_zero,
    input logic [           NANT-1:0] tone_ant_mask,
    input logic                       tone_sat,
    input logic                       m_axis_tvalid,
    input logic [AXIS_OUT_DATA_W-1:0] m_axis_tdata,
    input logic [    AXIS_USER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tlast
);

  // START
  // Not every checker uses every flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic started;
  logic judge;
  logic [STAGES:1] settled;
  /* verilator lint_on UNUSEDSIGNAL */

  czf_check_reset #(
      .HISTORY(STAGES)
  ) u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started),
      .judge  (judge),
      .settled(settled)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!settled[STAGES]);

  // LATENCY AND PASS-THROUGH
  a_latency :
  assert property (disable iff (!judge) tone_valid |-> ##STAGES m_axis_tvalid)
  else $error("tone lost in czf_tone");

  a_origin :
  assert property (m_axis_tvalid |-> $past(tone_valid, STAGES))
  else $error("output tone without an input tone");

  a_user_last :
  assert property (m_axis_tvalid |-> m_axis_tuser == $past(
      tone_user, STAGES
  ) && m_axis_tlast == $past(
      tone_last, STAGES
  ))
  else $error("TUSER or TLAST changed on the way through czf_tone");

  a_zeroed :
  assert property (m_axis_tvalid && $past(tone_zero, STAGES) |-> m_axis_tdata == '0)
  else $error("zeroed tone left with data");

  a_sat_valid :
  assert property (tone_sat |-> m_axis_tvalid && !$past(tone_zero, STAGES))
  else $error("saturation flag on a tone that was not multiplied");

  for (genvar p = 0; p < NANT; p++) begin : g_antenna
    a_masked :
    assert property (m_axis_tvalid && !$past(
        tone_ant_mask[p], STAGES
    ) |-> m_axis_tdata[2*IQ_W*p+:2*IQ_W] == '0)
    else $error("antenna %0d outside the mask has data", p);
  end

endmodule

bind czf_tone czf_tone_check #(
    .STAGES(STAGES)
) u_tone_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .tone_valid   (tone.valid),
    .tone_user    (tone.user),
    .tone_last    (tone.last),
    .tone_zero    (tone.zero),
    .tone_ant_mask(tone.ant_mask),
    .tone_sat     (tone.sat),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);
