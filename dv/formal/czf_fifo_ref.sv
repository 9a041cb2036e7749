// Reference FIFO of tags with a mark on every entry, for queue-order proofs.
module czf_fifo_ref #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,      // ignored when full at the start of the cycle
    input logic [WIDTH-1:0] push_tag,
    input logic             pop,       // ignored when empty
    input logic             mark,      // marks every entry left after the pop

    output logic [COUNT_W-1:0] count,
    output logic [  WIDTH-1:0] head_tag,
    output logic               head_marked,
    output logic               full
);

  logic [  DEPTH-1:0][WIDTH-1:0] tag;
  logic [  DEPTH-1:0]            marked;
  logic [COUNT_W-1:0]            kept;
  logic                          take;
  logic                          put;

  assign full        = count == COUNT_W'(DEPTH);
  assign take        = pop && count != '0;
  assign put         = push && !full;
  assign kept        = count - COUNT_W'(take);
  assign head_tag    = tag[0];
  assign head_marked = marked[0];

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else count <= kept + COUNT_W'(put);
  end

  // Entry 0 is the head, and the other entries move up by one on a pop.
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (take && i < DEPTH - 1) begin
        tag[i]    <= tag[i+1];
        marked[i] <= marked[i+1] | mark;
      end else begin
        marked[i] <= marked[i] | mark;
      end
      if (put && kept == COUNT_W'(i)) begin
        tag[i]    <= push_tag;
        marked[i] <= 1'b0;
      end
    end
  end

endmodule
