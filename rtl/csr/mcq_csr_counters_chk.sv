// Assertions for mcq_csr_counters: flush slots and the read-modify-write bypass
module mcq_csr_counters_chk
  import mcq_pkg::*;
#(
    parameter int unsigned WORD_W  = 9,
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned APB_GAP = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                apb_take,
    input port_t               walk_port,
    input logic  [GROUP_W-1:0] walk_group,

    input logic              add_valid,
    input logic [WORD_W-1:0] add_index,
    input logic              add_from_ram,
    input logic              add_from_sum,
    input logic              add_from_held,
    input logic              write_valid,
    input logic [WORD_W-1:0] write_index
);

  // Assertions armed after reset
  logic armed;

  mcq_reset_arm_chk u_reset_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam int unsigned GROUPS = NUM_CLASSES + 1;

  // Cycles since the last reset cycle, saturating past the gap. A reset
  // empties the flush pipeline and the accumulators, so a take before it
  // does not count against the spacing of a take after it.
  logic [$clog2(APB_GAP+2)-1:0] run_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_length <= '0;
    end else if (32'(run_length) <= APB_GAP) begin
      run_length <= run_length + 1'b1;
    end
  end

  // The accumulator sizing counts on this spacing of APB flushes
  for (genvar gap = 1; gap <= APB_GAP; gap++) begin : g_gap
    apb_flushes_spaced :
    assert property (@(posedge clk) disable iff (!armed)
        apb_take && 32'(run_length) >= gap |-> !$past(apb_take, gap))
    else $error("mcq_csr_counters: APB flushes %0d cycles apart", gap);
  end

  walk_in_range :
  assert property (@(posedge clk) disable iff (!armed)
      32'(walk_port) < NUM_PORTS && 32'(walk_group) < GROUPS)
  else $error("mcq_csr_counters: walk outside the counter words");

  // A word still in the pipeline must be forwarded, never read stale
  newest_copy_from_write_stage :
  assert property (@(posedge clk) disable iff (!armed)
      add_valid && write_valid && add_index == write_index |-> add_from_sum)
  else $error("mcq_csr_counters: word %0d not forwarded from the write stage", add_index);

  second_copy_from_hold :
  assert property (@(posedge clk) disable iff (!armed) add_valid && $past(
      write_valid
  ) && $past(
      write_index
  ) == add_index && !(write_valid && write_index == add_index) |-> add_from_held)
  else $error("mcq_csr_counters: word %0d not forwarded from the hold", add_index);

  ram_copy_is_current :
  assert property (@(posedge clk) disable iff (!armed)
      add_valid && add_from_ram |-> !(write_valid && write_index == add_index) &&
      !($past(
      write_valid
  ) && $past(
      write_index
  ) == add_index))
  else $error("mcq_csr_counters: word %0d read from the RAM while a write was pending", add_index);

endmodule
