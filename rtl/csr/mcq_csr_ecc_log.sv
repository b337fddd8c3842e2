// Log of the first memory error of one kind from any port
//
// The log holds the port and location of the first error seen while it was
// empty. Errors of several ports in one cycle log the lowest port number, and
// every error that finds the log full, or loses to a lower port, sets the
// overflow flag. A clear empties the log, and an error in the cycle of the
// clear is logged as the first after it.
module mcq_csr_ecc_log
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_mask_t                 error,
    input ecc_where_t [NUM_PORTS-1:0] where,
    input logic                       clear,

    output logic       valid,
    output logic       overflow,
    output port_t      port,
    output ecc_where_t location
);

  port_mask_t lower_error;
  port_mask_t first;
  logic       any_error;
  logic       several;
  logic       empty;
  port_t      first_port;
  ecc_where_t first_where;

  // Lowest erroring port, one-hot
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lower
    if (p == 0) begin : g_first
      assign lower_error[p] = 1'b0;
    end else begin : g_later
      assign lower_error[p] = |error[p-1:0];
    end
  end

  assign first = error & ~lower_error;
  assign any_error = (error != '0);
  assign several = ((error & lower_error) != '0);

  always_comb begin
    first_port  = '0;
    first_where = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_port  = first_port | (first[p] ? port_t'(p) : '0);
      first_where = first_where | (first[p] ? where[p] : '0);
    end
  end

  // Capture
  assign empty = !valid || clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid    <= 1'b0;
      overflow <= 1'b0;
    end else if (empty) begin
      valid    <= any_error;
      overflow <= several;
    end else if (any_error) begin
      overflow <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port     <= '0;
      location <= '0;
    end else if (empty) begin
      port     <= first_port;
      location <= first_where;
    end
  end

endmodule
