// Cells of every VOQ against the matches that take them, counted here from
// the buffers' increments and the issued matchings alone. An issue may only
// take a cell counted before its own cycle, so a VOQ holding one cell is never
// matched twice, whichever matchings of a slot request it. The counts are
// cleared as request aggregation clears its own: every pair of a flushed row
// or column while its flush lasts, and a quarantined VOQ at its release.
module mcq_voq_cells_chk
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [NUM_PORTS-1:0] inc_valid,
    input voq_t        [NUM_PORTS-1:0] inc_voq,
    input port_mask_t                  flush_ports,
    input port_t       [NUM_PORTS-1:0] thaw_dest,
    input class_mask_t [NUM_PORTS-1:0] thaw_class,
    input logic                        issue_valid,
    input issue_in_t   [NUM_PORTS-1:0] issue_by_input
);

  // Checker only, never synthesized, so these flags may start from initial
  // values. Behind the reset synchronizer the reset is itself random at the
  // first edge, so it counts from the second edge on.
  logic started;
  logic reset_seen;
  logic armed;

  initial started = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (started && !rst_n) reset_seen <= 1'b1;
  end

  assign armed = rst_n && reset_seen;

  typedef logic [IB_COUNT_W-1:0] cells_t;

  typedef struct packed {
    logic  found;
    port_t input_port;
    voq_t  voq;
  } where_t;

  cells_t                     cells       [NUM_PORTS][NUM_VOQ];
  logic       [NUM_PORTS-1:0] take;
  voq_t       [NUM_PORTS-1:0] take_voq;
  where_t                     overdrawn;
  port_mask_t                 flush_clear;

  always_comb begin
    overdrawn = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      take[i] = issue_valid && issue_by_input[i].valid && !issue_by_input[i].mcast;
      take_voq[i] = voq_index(issue_by_input[i].dest, issue_by_input[i].tclass);
      if (take[i] && cells[i][take_voq[i]] == '0 && !overdrawn.found) begin
        overdrawn = '{1'b1, port_t'(i), take_voq[i]};
      end
    end
  end

  // The rows register the flushed ports once more before clearing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_clear <= '0;
    end else begin
      flush_clear <= flush_ports;
    end
  end

  // Only the counters an input adds to or takes from are written, so the
  // model does not walk every counter of every input in every cycle. An add
  // and a take of one VOQ in one cycle cancel. The clears walk a row only
  // while a flush or a quarantine release needs it, and win over the update.
  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n || flush_clear[i]) begin
        /*verilator unroll_disable*/
        for (int q = 0; q < NUM_VOQ; q++) begin
          cells[i][q] <= '0;
        end
      end else begin
        if (!(inc_valid[i] && take[i] && inc_voq[i] == take_voq[i])) begin
          if (inc_valid[i]) begin
            cells[i][inc_voq[i]] <= cells[i][inc_voq[i]] + 1'b1;
          end
          if (take[i]) begin
            cells[i][take_voq[i]] <= cells[i][take_voq[i]] - 1'b1;
          end
        end
        if (flush_clear != '0 || thaw_class[i] != '0) begin
          /*verilator unroll_disable*/
          for (int q = 0; q < NUM_VOQ; q++) begin
            if (flush_clear[q/NUM_CLASSES]
                || (thaw_dest[i] == port_t'(q / NUM_CLASSES) && thaw_class[i][q%NUM_CLASSES])) begin
              cells[i][q] <= '0;
            end
          end
        end
      end
    end
  end

  issue_takes_counted_cell :
  assert property (@(posedge clk) disable iff (!armed) !overdrawn.found)
  else
    $error(
        "mcq_request_agg: input %0d matched VOQ %0d (output %0d class %0d) with no cell counted",
        overdrawn.input_port,
        overdrawn.voq,
        overdrawn.voq[VOQ_W-1:CLASS_W],
        overdrawn.voq[CLASS_W-1:0]
    );

endmodule
