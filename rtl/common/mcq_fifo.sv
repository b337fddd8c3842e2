// Flop FIFO with the head word visible on pop_data while not empty
//
// Push while full and pop while empty are not allowed, even together with a
// pop or a push in the same cycle, and the bound checker flags both. Storage
// is not reset, so pop_data is undefined while the FIFO is empty.
module mcq_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= push_data;
    end
  end

  assign pop_data = storage[read_ptr];

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  assign empty = (count == '0);
  assign full  = (count == COUNT_W'(DEPTH));

endmodule
