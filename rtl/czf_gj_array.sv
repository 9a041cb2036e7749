// Gauss-Jordan row update on eight complex PEs, with the run store between pivot steps.
module czf_gj_array
  import czf_pkg::*;
#(
    parameter  int SLOTS        = 4,
    parameter  int DRAIN_ADDR_W = 4,
    localparam int SLOT_INDEX_W = $clog2(SLOTS),
    localparam int RUN_DEPTH    = SLOTS * NSTREAM
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic [     NSTREAM-1:0]              lane_used,
    // Row issue
    input  logic                                 issue_valid,
    input  logic                                 issue_from_load,
    input  logic [SLOT_INDEX_W-1:0]              issue_slot,
    input  logic [    STREAM_W-1:0]              issue_row,
    input  logic [    STREAM_W-1:0]              issue_pivot,
    input  logic                                 issue_to_drain,
    input  logic [DRAIN_ADDR_W-1:0]              issue_drain_addr,
    // Load buffer row, one cycle after the issue
    input  cfp_t [     NSTREAM-1:0]              load_row,
    // Scaled pivot row and pivot reciprocal of each slot
    input  cfp_t [       SLOTS-1:0][NSTREAM-1:0] pivot_row,
    input  fp_t  [       SLOTS-1:0]              pivot_recip,
    // Updated row, ARRAY_LAT cycles after the issue
    output logic                                 out_valid,
    output logic                                 out_to_drain,
    output logic [DRAIN_ADDR_W-1:0]              out_drain_addr,
    output cfp_t [     NSTREAM-1:0]              out_data,
    output logic                                 out_overflow
);

  localparam int OPERAND_LAT = 2;  // RAM read, then operand register
  localparam int PE_LAT = CMUL_LAT + FADD_LAT;
  localparam int ARRAY_LAT = OPERAND_LAT + PE_LAT;

  typedef struct packed {
    logic                    from_load;
    logic                    to_drain;
    logic [DRAIN_ADDR_W-1:0] drain_addr;
    logic [SLOT_INDEX_W-1:0] slot;
    logic [STREAM_W-1:0]     row;
    logic [STREAM_W-1:0]     pivot;
  } row_ctl_t;

  // CONTROL PIPELINE
  logic     [ARRAY_LAT-1:0] ctl_valid;
  row_ctl_t                 ctl       [ARRAY_LAT];
  row_ctl_t                 issue_ctl;

  assign issue_ctl = '{
          from_load: issue_from_load,
          to_drain: issue_to_drain,
          drain_addr: issue_drain_addr,
          slot: issue_slot,
          row: issue_row,
          pivot: issue_pivot
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ctl_valid <= '0;
    end else begin
      ctl_valid <= {ctl_valid[ARRAY_LAT-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < ARRAY_LAT; s++) ctl[s] <= '0;
    end else begin
      ctl[0] <= issue_ctl;
      for (int s = 1; s < ARRAY_LAT; s++) ctl[s] <= ctl[s-1];
    end
  end

  // RUN STORE
  // A step reads its rows in the slot's slice and writes them ARRAY_LAT cycles later, in the
  // next slice, so the read and the write of one cycle always belong to different slots.
  cfp_t [              NSTREAM-1:0] run_row;
  logic                             run_re;
  logic                             run_we;
  logic [SLOT_INDEX_W+STREAM_W-1:0] run_waddr;

  assign run_re = issue_valid && !issue_from_load && issue_row != issue_pivot;
  assign run_we = out_valid && !out_to_drain;
  assign run_waddr = {ctl[ARRAY_LAT-1].slot, ctl[ARRAY_LAT-1].row};

  czf_ram_1r1w #(
      .DEPTH(RUN_DEPTH),
      .WIDTH(NSTREAM * $bits(cfp_t))
  ) u_run_store (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (run_re),
      .raddr({issue_slot, issue_row}),
      .rdata(run_row),
      .we   (run_we),
      .waddr(run_waddr),
      .wdata(out_data)
  );

  // OPERAND SELECT
  // Lane p of an eliminated row is -A[i][p] r, formed as 0 - A[i][p] (r + 0j). The pivot row
  // itself passes its scaled values through as a - 0 * 0, which is exact.
  cfp_t [NSTREAM-1:0] source_row;
  cfp_t               row_pivot_entry;
  cfp_t               recip_entry;
  logic               pivot_pass;
  cfp_t [NSTREAM-1:0] operand_a;
  cfp_t [NSTREAM-1:0] operand_b;
  cfp_t [NSTREAM-1:0] operand_c;

  assign source_row      = ctl[0].from_load ? load_row : run_row;
  assign row_pivot_entry = source_row[ctl[0].pivot];
  assign recip_entry.re  = pivot_recip[ctl[0].slot];
  assign recip_entry.im  = FP_ZERO;
  assign pivot_pass      = ctl[0].row == ctl[0].pivot;

  always_comb begin
    for (int j = 0; j < NSTREAM; j++) begin
      if (pivot_pass) begin
        operand_a[j] = ctl[0].pivot == STREAM_W'(j) ? recip_entry : pivot_row[ctl[0].slot][j];
        operand_b[j] = '0;
        operand_c[j] = '0;
      end else if (ctl[0].pivot == STREAM_W'(j)) begin
        operand_a[j] = '0;
        operand_b[j] = row_pivot_entry;
        operand_c[j] = recip_entry;
      end else begin
        operand_a[j] = source_row[j];
        operand_b[j] = row_pivot_entry;
        operand_c[j] = pivot_row[ctl[0].slot][j];
      end
    end
  end

  cfp_t [NSTREAM-1:0] pe_a;
  cfp_t [NSTREAM-1:0] pe_b;
  cfp_t [NSTREAM-1:0] pe_c;

  always_ff @(posedge clk) begin
    pe_a <= operand_a;
    pe_b <= operand_b;
    pe_c <= operand_c;
  end

  // PROCESSING ELEMENTS
  logic [NSTREAM-1:0] pe_overflow;

  for (genvar j = 0; j < NSTREAM; j++) begin : g_pe
    czf_gj_pe u_pe (
        .clk     (clk),
        .a       (pe_a[j]),
        .b       (pe_b[j]),
        .c       (pe_c[j]),
        .y       (out_data[j]),
        .overflow(pe_overflow[j])
    );
  end

  assign out_valid      = ctl_valid[ARRAY_LAT-1];
  assign out_to_drain   = ctl[ARRAY_LAT-1].to_drain;
  assign out_drain_addr = ctl[ARRAY_LAT-1].drain_addr;
  assign out_overflow   = out_valid && |(pe_overflow & lane_used);

endmodule
