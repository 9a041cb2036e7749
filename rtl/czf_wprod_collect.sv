// Gathers the lanes of a row that arrive one a cycle, for a whole-row write to a ring of rows.
module czf_wprod_collect
  import czf_pkg::*;
#(
    parameter  int DEPTH  = 64,            // rows of the ring
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                valid,
    input  logic [STREAM_W-1:0] lane,
    input  logic                row_end,  // last lane of the row
    input  cfp_t                data,
    output logic                we,
    output logic [  ADDR_W-1:0] waddr,
    output cfp_t [ NSTREAM-1:0] row
);

  // Lane 7 is never held, because it is always the last lane of a row. It takes the arriving
  // entry in every write, which leaves it unused whenever the row ends earlier.
  cfp_t [NSTREAM-2:0] held;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NSTREAM - 1; j++) begin
      if (valid && lane == STREAM_W'(j)) held[j] <= data;
    end
  end

  always_comb begin
    for (int j = 0; j < NSTREAM - 1; j++) row[j] = lane == STREAM_W'(j) ? data : held[j];
    row[NSTREAM-1] = data;
  end

  assign we = valid && row_end;

  // Rows are written in order, so the write address is a counter.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waddr <= '0;
    end else if (we) begin
      waddr <= waddr + 1'b1;
    end
  end

endmodule
