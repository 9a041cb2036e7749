// Stores the sample groups' columns of each selection pass as conjugated rows, and the SNR codes.
module czf_sel_load
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job and passes
    input  logic                                 start,
    input  logic                                 flush,
    input  logic                                 pass_start,
    input  logic [SEL_STREAM_W-1:0]              pass_first_stream,
    input  logic [    SAMPLE_W-1:0]              samples_m1,
    input  logic [     NSAMPLE-1:0][GROUP_W-1:0] sample,
    output logic                                 pass_stored,

    // Columns
    input logic                vcol_valid,
    input logic [ GROUP_W-1:0] vcol_grp,
    input logic [STREAM_W-1:0] vcol_stream,
    input logic                vcol_beat,
    input logic                vcol_last,
    input cfp_t [   NLANE-1:0] vcol_data,

    // Header step codes
    input  logic                                   snr_valid,
    input  logic [   STREAM_W-1:0]                 snr_row,
    input  logic [            2:0]                 snr_count,
    input  logic [     MAX_NC-1:0][SNR_CODE_W-1:0] snr_code,
    output logic [SEL_STREAMS-1:0][SNR_CODE_W-1:0] codes,

    // Half-row writes, beat 0 of a row before beat 1 at F = 16
    output logic               we,
    output logic [SEL_ROW_W:0] waddr,
    output cfp_t [  NLANE-1:0] wdata,

    output logic wide  // F = 16, from the first column of beat 1 in the job
);

  // PASS
  logic                    in_pass;
  logic [SEL_STREAM_W-1:0] first_stream;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_pass <= 1'b0;
    end else if (pass_start) begin
      in_pass <= 1'b1;
    end else if (pass_stored) begin
      in_pass <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) first_stream <= pass_first_stream;
  end

  // FRAME
  // Every column of a job at F = 16 has a beat 1, and the iterations start after the passes, so
  // the frame is known long before it is used.
  always_ff @(posedge clk) begin
    if (!rst_n || start) wide <= 1'b0;
    else if (vcol_valid && in_pass && vcol_beat) wide <= 1'b1;
  end

  // SAMPLE MATCH
  // The samples are strictly increasing, so at most one matches, and the lowest is taken.
  logic                hit;
  logic [SAMPLE_W-1:0] hit_index;

  always_comb begin
    hit       = 1'b0;
    hit_index = '0;
    for (int i = NSAMPLE - 1; i >= 0; i--) begin
      if (SAMPLE_W'(i) <= samples_m1 && vcol_grp == sample[i]) begin
        hit       = 1'b1;
        hit_index = SAMPLE_W'(i);
      end
    end
  end

  // ROW WRITE
  logic                    last_sample_stored;
  logic [SEL_STREAM_W-1:0] row_stream;

  assign row_stream = first_stream + SEL_STREAM_W'(vcol_stream);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      we                 <= 1'b0;
      last_sample_stored <= 1'b0;
    end else begin
      we                 <= vcol_valid && in_pass && hit;
      last_sample_stored <= vcol_valid && in_pass && hit && vcol_last && hit_index == samples_m1;
    end
  end

  always_ff @(posedge clk) begin
    waddr <= {row_stream, hit_index, vcol_beat};
    for (int a = 0; a < NLANE; a++) begin
      wdata[a].re <= vcol_data[a].re;
      wdata[a].im <= fp_neg(vcol_data[a].im);
    end
  end

  // PASS STORED
  // Three cycles after the item, the row having been written in the second.
  logic stored_delay;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stored_delay <= 1'b0;
      pass_stored  <= 1'b0;
    end else begin
      stored_delay <= last_sample_stored;
      pass_stored  <= stored_delay;
    end
  end

  // SNR CODES
  logic                                    code_valid;
  logic [SEL_STREAM_W-1:0]                 code_stream;
  logic [             2:0]                 code_count;
  logic [      MAX_NC-1:0][SNR_CODE_W-1:0] code_value;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) code_valid <= 1'b0;
    else code_valid <= snr_valid && in_pass;
  end

  always_ff @(posedge clk) begin
    code_stream <= first_stream + SEL_STREAM_W'(snr_row);
    code_count  <= snr_count;
    code_value  <= snr_code;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      codes <= '0;
    end else if (code_valid) begin
      for (int n = 0; n < MAX_NC; n++) begin
        if (3'(n) < code_count) codes[code_stream+SEL_STREAM_W'(n)] <= code_value[n];
      end
    end
  end

endmodule
