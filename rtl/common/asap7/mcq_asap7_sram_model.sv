// Simulation model shared by the fakeram7 one-port macros. The platform
// Liberty gives rd_out a clock-to-output arc only, so we model a read as
// registered and leave rd_out unknown after a write or an idle cycle.
module mcq_asap7_sram_model #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
