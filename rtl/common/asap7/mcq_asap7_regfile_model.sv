// Simulation model shared by the fakeregfile one-read one-write macros. A
// read is registered on rclk. A read of the word being written in the same
// cycle returns unknown data, because the Liberty model does not define it.
module mcq_asap7_regfile_model #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
