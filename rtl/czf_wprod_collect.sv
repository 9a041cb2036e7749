// Gathers the lanes of a row that arrive one a cycle, for a whole-row RAM write.
module czf_wprod_collect
  import czf_pkg::*;
(
    input  logic                clk,
    input  logic                valid,
    input  logic [STREAM_W-1:0] lane,
    input  cfp_t                data,
    input  logic                row_end,  // last lane of the row
    output logic                we,
    output cfp_t [ NSTREAM-1:0] row
);

  // Lane 7 is never held, because it can only be the last lane of a row. It takes the arriving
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

endmodule
