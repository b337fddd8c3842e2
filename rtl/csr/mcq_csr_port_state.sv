// Operational state of one port, which drives its port_up
//
// port_up rises when the port is enabled, the core is out of reset and the
// port has been down for at least PORT_UP_MIN cycles. It falls on the edge
// after a disable or a core reset. We count the cycles spent down, restarting
// at each fall and at each core reset, and the count runs on during the
// reset, so a long reset serves the whole minimum.
module mcq_csr_port_state
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                core_rst_n,
    input logic                core_reset_start,
    input logic                enable,
    input logic [UP_MIN_W-1:0] up_min,

    output logic port_up
);

  // Two state bits leave room for the drain steps of a disable
  typedef enum logic [1:0] {
    PORT_DOWN = 2'd0,
    PORT_UP   = 2'd1
  } port_state_e;

  localparam logic [UP_MIN_W-1:0] DOWN_CYCLES_MAX = '1;

  port_state_e                state;
  logic        [UP_MIN_W-1:0] down_cycles;
  logic                       may_run;

  assign may_run = enable && core_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= PORT_DOWN;
      down_cycles <= '0;
    end else begin
      case (state)
        PORT_DOWN: begin
          if (may_run && down_cycles >= up_min) begin
            state       <= PORT_UP;
            down_cycles <= '0;
          end else if (core_reset_start) begin
            down_cycles <= UP_MIN_W'(1);
          end else if (down_cycles != DOWN_CYCLES_MAX) begin
            down_cycles <= down_cycles + 1'b1;
          end
        end
        PORT_UP: begin
          if (!may_run) begin
            state       <= PORT_DOWN;
            down_cycles <= UP_MIN_W'(1);
          end
        end
        default: begin
          state       <= PORT_DOWN;
          down_cycles <= '0;
        end
      endcase
    end
  end

  assign port_up = (state == PORT_UP);

endmodule
