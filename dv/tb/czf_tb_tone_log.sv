module czf_tb_tone_log
  import czf_pkg::*;
(
    input logic                       clk,
    input logic                       m_axis_tvalid,
    input logic [AXIS_OUT_DATA_W-1:0] m_axis_tdata,
    input logic [    AXIS_USER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tlast
);

  int     fd;
  longint cycle;

  // OPEN
  // The log is written only when a file is given, so the monitor can stay in every build.
  initial begin : open_log
    string path;
    fd = 0;
    cycle = 0;
    if ($value$plusargs("tone_log=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "tone log: cannot open %s", path);
      $fdisplay(fd, "# cycle tuser tlast tdata");
    end
  end

  // RECORD
  always @(posedge clk) begin : record
    if (fd != 0 && m_axis_tvalid === 1'b1) begin
      $fdisplay(fd, "%0d %h %b %h", cycle, m_axis_tuser, m_axis_tlast, m_axis_tdata);
    end
    cycle <= cycle + 1;
  end

  final begin : close_log
    if (fd != 0) $fclose(fd);
  end

endmodule

bind czf_top czf_tb_tone_log u_tb_tone_log (
    .clk          (clk),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);
