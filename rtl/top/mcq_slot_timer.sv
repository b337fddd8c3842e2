// Free-running slot phase, restarted by core reset
module mcq_slot_timer
  import mcq_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    output phase_t phase
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

endmodule
