// Two-port RAM, one read and one write port, with registered read data.
module czf_ram_1r1w
  import czf_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = address_width(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n = 1'b1,  // open to keep the array across a reset
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    logic unused_reset;

    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      if (we) memory[waddr] <= wdata;
      if (re) rdata <= memory[raddr];
    end

  end else begin : g_macros
    // COPY TABLE
    // The array is held twice, in two one-port copies, and one bit a word tells which copy has
    // its latest value. A read takes that copy and the write of the same cycle goes to the other,
    // so both ports are served in every cycle.
    localparam int COPIES = 2;

    logic [DEPTH-1:0] live_copy;
    logic             read_copy;
    logic             write_copy;
    logic             data_copy;

    assign read_copy = live_copy[raddr];

    // Reset clears the table, which loses the array, so a wrapper whose contents must outlive a
    // reset leaves rst_n open. Any other instance connects it, because a netlist started from
    // unknown values would pass an unknown copy from each read to the write of the same cycle and
    // never recover.
    always_comb begin
      write_copy = 1'b0;
      if (re && !read_copy) write_copy = 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live_copy <= '0;
        data_copy <= 1'b0;
      end else begin
        if (we) live_copy[waddr] <= write_copy;
        if (re) data_copy <= read_copy;
      end
    end

    // COPIES
    logic [WIDTH-1:0] copy_rdata[COPIES];

    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      logic              copy_read;
      logic              copy_write;
      logic [ADDR_W-1:0] copy_addr;

      assign copy_read  = re && read_copy == 1'(c);
      assign copy_write = we && write_copy == 1'(c);
      assign copy_addr  = copy_write ? waddr : raddr;

      czf_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_copy (
          .clk  (clk),
          .en   (copy_read || copy_write),
          .we   (copy_write),
          .addr (copy_addr),
          .wdata(wdata),
          .rdata(copy_rdata[c])
      );
    end

    assign rdata = copy_rdata[data_copy];
  end

endmodule
