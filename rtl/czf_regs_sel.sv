// Selection table in flops: candidates, sample groups and thresholds, with their lock and reads.
module czf_regs_sel
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, page 0x400 to 0x7FF
    input  logic                  sel,     // first access cycle only
    input  logic                  write,
    input  logic [           9:2] addr,
    input  logic [APB_DATA_W-1:0] wdata,
    input  logic                  lock,    // a selection job is queued or running
    output logic                  hit,
    output logic                  locked,
    output logic [APB_DATA_W-1:0] rdata,

    output logic [NCAND-1:0][LAYOUT_W-1:0] cand_layout,

    czf_seltab_if.regs seltab
);

  localparam int CAND_LO = 0;
  localparam int CAND_HI = 1;
  localparam int CAND_LEN = 2;
  localparam int CAND_CFG = 3;

  // Word offsets in the page
  localparam logic [9:2] OFS_ALPHA2 = REG_SEL_ALPHA2[9:2];
  localparam logic [9:2] OFS_MIN_METRIC = REG_SEL_MIN_METRIC[9:2];
  localparam logic [9:6] SAMPLE_PAGE = SEL_SAMPLE_BASE[9:6];
  localparam logic [FP_EXP_W-1:0] EXP_ONE = FP_EXP_W'(FP_BIAS);

  if (SEL_CAND_BASE[9:0] != 10'h000 || 16 * NCAND != 512) begin : g_cand_window
    $error("the candidate window is decoded as the lower half of the page");
  end

  // ACCESS DECODE
  logic                cand_sel;
  logic [  CAND_W-1:0] cand_index;
  logic [         1:0] cand_reg;
  logic                sample_sel;
  logic [SAMPLE_W-1:0] sample_index;
  logic                alpha2_sel;
  logic                min_metric_sel;
  logic                write_en;

  assign cand_sel       = (addr[9] == 1'b0);
  assign cand_index     = addr[8:4];
  assign cand_reg       = addr[3:2];
  assign sample_sel     = (addr[9:6] == SAMPLE_PAGE);
  assign sample_index   = addr[5:2];
  assign alpha2_sel     = (addr == OFS_ALPHA2);
  assign min_metric_sel = (addr == OFS_MIN_METRIC);

  assign hit            = cand_sel || sample_sel || alpha2_sel || min_metric_sel;
  assign locked         = sel && write && hit && lock;
  assign write_en       = sel && write && hit && !lock;

  // TABLE
  // Streams are stored minus one, as written, and the count is formed on the way out.
  logic [  NCAND-1:0][  AXI_ADDR_W-1:0] cand_addr;
  logic [  NCAND-1:0][REPORT_LEN_W-1:0] cand_len;
  logic [  NCAND-1:0][             1:0] cand_nc_m1;
  logic [NSAMPLE-1:0][     GROUP_W-1:0] sample;
  fp_t                                  alpha2;
  fp_t                                  min_metric;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_addr   <= '0;
      cand_len    <= '0;
      cand_layout <= '0;
      cand_nc_m1  <= '0;
      sample      <= '0;
      alpha2      <= SEL_ALPHA2_RESET;
      min_metric  <= FP_ZERO;
    end else if (write_en) begin
      if (cand_sel) begin
        unique case (cand_reg)
          2'(CAND_LO):  cand_addr[cand_index][31:0] <= wdata;
          2'(CAND_HI):  cand_addr[cand_index][AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
          2'(CAND_LEN): cand_len[cand_index] <= wdata[REPORT_LEN_W-1:0];
          2'(CAND_CFG): begin
            cand_layout[cand_index] <= wdata[LAYOUT_W-1:0];
            cand_nc_m1[cand_index]  <= wdata[5:4];
          end
        endcase
      end else if (sample_sel) begin
        sample[sample_index] <= wdata[GROUP_W-1:0];
      end else if (alpha2_sel) begin
        alpha2 <= wdata[FP_W-1:0];
      end else begin
        min_metric <= wdata[FP_W-1:0];
      end
    end
  end

  // TABLE VIEWS
  sel_cand_t [NCAND-1:0] cand;

  always_comb begin
    for (int c = 0; c < NCAND; c++) begin
      cand[c].addr   = cand_addr[c];
      cand[c].len    = cand_len[c];
      cand[c].layout = cand_layout[c];
      cand[c].nc     = 3'(cand_nc_m1[c]) + 3'd1;
    end
  end

  always_comb begin
    for (int c = 0; c < NCAND; c++) seltab.entries.cand[c].nc = cand[c].nc;
    seltab.entries.sample     = sample;
    seltab.entries.alpha2     = alpha2;
    seltab.entries.min_metric = min_metric;
  end

  // CANDIDATE READ PORT
  if (seltab.READ_LAT != 1) begin : g_read_latency
    $error("candidate read port is built for a latency of 1");
  end

  sel_cand_t rd_data;

  always_ff @(posedge clk) begin
    if (seltab.rd_en) rd_data <= cand[seltab.rd_cand];
  end

  assign seltab.rd_data = rd_data;

  // SAMPLE ORDER AND THRESHOLDS
  // The job's sample count arrives as an index, so the checks of czf_jobctl read one flag. Only the
  // sign and exponent of the two thresholds are looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  fp_fields_t               alpha2_fields;
  fp_fields_t               min_metric_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NSAMPLE-2:0] order_bad;
  logic                     threshold_bad;
  logic       [GROUP_W-1:0] last_sample;
  logic                     table_bad;

  assign alpha2_fields     = alpha2;
  assign min_metric_fields = min_metric;

  always_comb begin
    for (int i = 0; i < NSAMPLE - 1; i++) begin
      order_bad[i] = (SAMPLE_W'(i) < seltab.last_index) && (sample[i] >= sample[i+1]);
    end
  end

  assign threshold_bad = alpha2_fields.sign || (alpha2_fields.exponent == '0) ||
      (alpha2_fields.exponent >= EXP_ONE) ||
      (min_metric_fields.sign && (min_metric_fields.exponent != '0));

  always_ff @(posedge clk) begin
    last_sample <= sample[seltab.last_index];
    table_bad   <= (order_bad != '0) || threshold_bad;
  end

  assign seltab.last_sample = last_sample;
  assign seltab.table_bad   = table_bad;

  // READ DATA
  always_comb begin
    rdata = '0;
    if (cand_sel) begin
      unique case (cand_reg)
        2'(CAND_LO):  rdata = cand_addr[cand_index][31:0];
        2'(CAND_HI):  rdata[AXI_ADDR_W-33:0] = cand_addr[cand_index][AXI_ADDR_W-1:32];
        2'(CAND_LEN): rdata[REPORT_LEN_W-1:0] = cand_len[cand_index];
        2'(CAND_CFG): begin
          rdata[LAYOUT_W-1:0] = cand_layout[cand_index];
          rdata[5:4] = cand_nc_m1[cand_index];
        end
      endcase
    end else if (sample_sel) begin
      rdata[GROUP_W-1:0] = sample[sample_index];
    end else if (alpha2_sel) begin
      rdata[FP_W-1:0] = alpha2;
    end else if (min_metric_sel) begin
      rdata[FP_W-1:0] = min_metric;
    end
  end

endmodule
