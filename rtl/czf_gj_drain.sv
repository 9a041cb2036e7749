// Gauss-Jordan drain buffer and the fixed-latency release of X to czf_wprod.
module czf_gj_drain
  import czf_pkg::*;
#(
    parameter  int DRAIN_DEPTH  = 16,
    parameter  int OUT_DEPTH    = 16,
    localparam int DRAIN_ADDR_W = $clog2(DRAIN_DEPTH),
    localparam int OUT_INDEX_W  = $clog2(OUT_DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic          [    COUNT8_W-1:0] k,
    input  logic                             su,
    input  logic          [     NSTREAM-1:0] lane_used,
    // Group arrival
    input  logic                             arrive,
    input  logic          [     GROUP_W-1:0] arrive_grp,
    input  logic                             arrive_last,
    output logic          [ OUT_INDEX_W-1:0] arrive_index,
    output logic          [DRAIN_ADDR_W-1:0] arrive_drain_base,
    // Rows of X from the last pivot step
    input  logic                             write_valid,
    input  logic          [DRAIN_ADDR_W-1:0] write_addr,
    input  cfp_t          [     NSTREAM-1:0] write_data,
    // Pivot tests
    input  logic                             test_valid,
    input  logic          [ OUT_INDEX_W-1:0] test_group,
    input  logic                             test_first,
    input  logic                             test_bad,
    // Release
           czf_ginv_if.gj                    ginv,
    output logic                             singular
);

  localparam int TIME_W = 9;
  localparam int READ_LAT = 3;  // release start, drain read, output register

  // TIMEBASE
  logic [TIME_W-1:0] now;
  logic [TIME_W-1:0] release_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Arrival is seen one cycle after the last entry, and the read starts READ_LAT cycles before
  // the first row leaves. The K pivot steps take the same cycles at both frames, so the release
  // waits GINV_LAT_PERIODS periods of F = 8, 8K cycles each, also when P is 16K.
  assign release_delay = TIME_W'(ginv.GINV_LAT_CYCLES - 1 - READ_LAT)
      + TIME_W'(k) * TIME_W'(NLANE * ginv.GINV_LAT_PERIODS);

  // GROUP QUEUE
  typedef struct packed {
    logic [GROUP_W-1:0]      grp;
    logic                    last;
    logic [DRAIN_ADDR_W-1:0] drain_base;
    logic [TIME_W-1:0]       due;
  } group_entry_t;

  group_entry_t                    queue         [OUT_DEPTH];
  logic         [   OUT_DEPTH-1:0] flagged;
  logic         [ OUT_INDEX_W-1:0] write_ptr;
  logic         [ OUT_INDEX_W-1:0] read_ptr;
  logic         [   OUT_INDEX_W:0] count;
  logic         [DRAIN_ADDR_W-1:0] drain_alloc;
  logic                            release_start;
  logic                            releasing;
  logic         [    STREAM_W-1:0] release_row;
  group_entry_t                    head;

  assign head              = queue[read_ptr];
  assign release_start     = count != '0 && !releasing && head.due == now;
  assign arrive_index      = write_ptr;
  assign arrive_drain_base = drain_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      count       <= '0;
      drain_alloc <= '0;
    end else begin
      if (arrive) begin
        write_ptr   <= write_ptr + 1'b1;
        drain_alloc <= drain_alloc + DRAIN_ADDR_W'(k);
      end
      if (release_start) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (OUT_INDEX_W + 1)'(arrive) - (OUT_INDEX_W + 1)'(release_start);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < OUT_DEPTH; i++) queue[i] <= '0;
    end else if (arrive) begin
      queue[write_ptr] <= '{
          grp: arrive_grp,
          last: arrive_last,
          drain_base: drain_alloc,
          due: now + release_delay
      };
    end
  end

  // A group is flagged when any of its pivots fails, so the first test sets the bit and later
  // tests only add to it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged <= '0;
    end else begin
      if (arrive) begin
        flagged[write_ptr] <= 1'b0;
      end
      if (test_valid) begin
        flagged[test_group] <= test_bad || (!test_first && flagged[test_group]);
      end
    end
  end

  // RELEASE SEQUENCE
  logic [     GROUP_W-1:0] release_grp;
  logic                    release_last;
  logic                    release_identity;
  logic                    release_flagged;
  logic [DRAIN_ADDR_W-1:0] release_base;
  logic                    release_final;

  assign release_final = release_row == STREAM_W'(k - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      releasing   <= 1'b0;
      release_row <= '0;
    end else if (release_start) begin
      releasing   <= 1'b1;
      release_row <= '0;
    end else if (releasing) begin
      releasing   <= !release_final;
      release_row <= release_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_grp      <= '0;
      release_last     <= 1'b0;
      release_flagged  <= 1'b0;
      release_identity <= 1'b0;
      release_base     <= '0;
    end else if (release_start) begin
      release_grp      <= head.grp;
      release_last     <= head.last;
      release_flagged  <= !su && flagged[read_ptr];
      release_identity <= su || flagged[read_ptr];
      release_base     <= head.drain_base;
    end
  end

  // DRAIN BUFFER
  cfp_t [     NSTREAM-1:0] drain_row;
  logic [DRAIN_ADDR_W-1:0] drain_raddr;

  assign drain_raddr = release_base + DRAIN_ADDR_W'(release_row);

  czf_ram_1r1w #(
      .DEPTH(DRAIN_DEPTH),
      .WIDTH(NSTREAM * $bits(cfp_t))
  ) u_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (releasing),
      .raddr(drain_raddr),
      .rdata(drain_row),
      .we   (write_valid),
      .waddr(write_addr),
      .wdata(write_data)
  );

  // OUTPUT REGISTER
  logic                read_valid;
  logic [STREAM_W-1:0] read_row;
  logic                read_last;
  cfp_t [ NSTREAM-1:0] release_data;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_valid <= 1'b0;
      ginv.valid <= 1'b0;
      singular   <= 1'b0;
    end else begin
      read_valid <= releasing;
      ginv.valid <= read_valid;
      singular   <= read_valid && read_row == '0 && release_flagged;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_row  <= '0;
      read_last <= 1'b0;
    end else begin
      read_row  <= release_row;
      read_last <= release_final;
    end
  end

  always_comb begin
    for (int j = 0; j < NSTREAM; j++) begin
      if (!lane_used[j]) begin
        release_data[j] = '0;
      end else if (release_identity) begin
        release_data[j] = '{re: read_row == STREAM_W'(j) ? FP_ONE : FP_ZERO, im: FP_ZERO};
      end else begin
        release_data[j] = drain_row[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ginv.grp      <= '0;
      ginv.grp_last <= 1'b0;
      ginv.row      <= '0;
      ginv.last     <= 1'b0;
      ginv.identity <= 1'b0;
    end else begin
      ginv.grp      <= release_grp;
      ginv.grp_last <= release_last;
      ginv.row      <= read_row;
      ginv.last     <= read_last;
      ginv.identity <= release_identity;
    end
  end

  always_ff @(posedge clk) begin
    ginv.data <= release_data;
  end

endmodule
