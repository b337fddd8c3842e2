// Operational state of one port, which drives its port_up and its flush
//
// A disable lowers port_up at once, waits FLUSH_DRAIN_CYCLES after its fall for
// matchings in flight to land, then holds the flush request until every unit
// reports done and waits for the done bits to fall again. port_up rises only
// from PORT_DOWN, once the port is enabled, the core is out of reset and
// port_up has been low for PORT_UP_MIN cycles since it last fell, resets
// included. A core reset empties every queue itself, so it abandons the
// sequence and goes straight to PORT_DOWN. The register reset starts in
// PORT_DRAIN, so the core is flushed as for a disable.
module mcq_csr_port_state
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                core_rst_n,
    input logic                enable,
    input logic [UP_MIN_W-1:0] up_min,

    // Registered AND and OR of the units' done bits for this port
    input logic flush_all_done,
    input logic flush_any_done,

    output logic port_up,
    output logic port_up_next,
    output logic flush_request,
    output logic port_down
);

  // One-hot, so that every output is a flop
  typedef enum logic [4:0] {
    PORT_DOWN    = 5'b00001,
    PORT_UP      = 5'b00010,
    PORT_DRAIN   = 5'b00100,
    PORT_FLUSH   = 5'b01000,
    PORT_RELEASE = 5'b10000
  } port_state_e;

  localparam int unsigned DOWN_BIT = 0;
  localparam int unsigned UP_BIT = 1;
  localparam int unsigned FLUSH_BIT = 3;

  localparam logic [UP_MIN_W-1:0] DOWN_CYCLES_MAX = '1;
  localparam int unsigned DRAIN_W = $clog2(FLUSH_DRAIN_CYCLES + 1);
  // port_up trails the state by a cycle, so the drain runs one cycle longer
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(FLUSH_DRAIN_CYCLES);

  port_state_e                state;
  logic        [UP_MIN_W-1:0] down_cycles;
  logic        [ DRAIN_W-1:0] drain_cycles;
  logic                       may_run;
  logic                       port_up_d;
  logic                       port_up_q;

  assign may_run = enable && core_rst_n;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= PORT_DRAIN;
      drain_cycles <= '0;
    end else if (!core_rst_n) begin
      state        <= PORT_DOWN;
      drain_cycles <= '0;
    end else begin
      case (state)
        PORT_DOWN: begin
          if (may_run && down_cycles >= up_min) begin
            state <= PORT_UP;
          end
        end
        PORT_UP: begin
          if (!may_run) begin
            state        <= PORT_DRAIN;
            drain_cycles <= '0;
          end
        end
        PORT_DRAIN: begin
          drain_cycles <= drain_cycles + 1'b1;
          if (drain_cycles == DRAIN_LAST) begin
            state <= PORT_FLUSH;
          end
        end
        PORT_FLUSH: begin
          if (flush_all_done) begin
            state <= PORT_RELEASE;
          end
        end
        PORT_RELEASE: begin
          if (!flush_any_done) begin
            state <= PORT_DOWN;
          end
        end
        default: begin
          state <= PORT_DOWN;
        end
      endcase
    end
  end

  // Low time of port_up
  //
  // No reset touches the count, because the time in either reset counts as
  // low time. It holds one while port_up is high and then runs from the
  // fall, taken from the input of port_up_q, so every way down gives the same
  // count. It leads the low cycles of port_up by one, because the state
  // decides the rise a cycle before port_up follows. Before the first fall
  // after power-up the count is undefined, which can only bring that first
  // rise earlier.
  always_ff @(posedge clk) begin
    if (port_up_d) begin
      down_cycles <= UP_MIN_W'(1);
    end else if (down_cycles != DOWN_CYCLES_MAX) begin
      down_cycles <= down_cycles + 1'b1;
    end
  end

  // port_up is the state delayed by one cycle, so that the units can register
  // their pins gated by port_up_next. A core reset clears it at once, together
  // with the units, so the two always agree where the units are out of reset.
  // The register reset alone reaches it through the state a cycle later.
  assign port_up_d = core_rst_n && state[UP_BIT];

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      port_up_q <= 1'b0;
    end else begin
      port_up_q <= state[UP_BIT];
    end
  end

  assign port_up = port_up_q;
  assign port_up_next = state[UP_BIT];
  assign flush_request = state[FLUSH_BIT];
  assign port_down = state[DOWN_BIT];

endmodule
