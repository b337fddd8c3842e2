// Event accumulator of one counter, emptied into the counter RAM by a flush
module mcq_csr_acc_count #(
    parameter int unsigned WIDTH = 9,
    parameter int unsigned INC_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic [INC_W-1:0] increment,
    output logic [WIDTH-1:0] count
);

  // The events of the flush cycle start the next interval
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (flush) begin
      count <= WIDTH'(increment);
    end else begin
      count <= count + WIDTH'(increment);
    end
  end

endmodule
