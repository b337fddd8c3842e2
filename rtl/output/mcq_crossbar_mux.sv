// One output of one crossbar plane: a registered multiplexer from every
// input's read-out, selected by the held source of the current transfer
module mcq_crossbar_mux
  import mcq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       hold_valid,
    input  port_t                      hold_src,
    input  xbar_beat_t [NUM_PORTS-1:0] readout_beat,
    output xbar_beat_t                 out_beat
);

  xbar_beat_t selected;
  xbar_beat_t registered;
  logic       registered_valid;

  assign selected = readout_beat[hold_src];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      registered_valid <= 1'b0;
    end else begin
      registered_valid <= hold_valid && selected.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      registered <= selected;
    end
  end

  always_comb begin
    out_beat       = registered;
    out_beat.valid = registered_valid;
  end

endmodule
