// Assertions for mcq_ingress_order
module mcq_ingress_order_chk
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input barrier_t [NUM_VOQ-1:0] enqueued,
    input barrier_t [NUM_VOQ-1:0] claimed,
    input len_t     [NUM_VOQ-1:0] released,
    input len_t     [NUM_VOQ-1:0] voq_len,
    input logic     [NUM_VOQ-1:0] blocked,
    input logic     [NUM_VOQ-1:0] moving,
    input logic     [NUM_VOQ-1:0] ready,

    input logic dequeue_valid,
    input voq_t dequeue_voq,
    input logic enqueue_inc,
    input logic dequeue_topup,
    input logic enqueue_release,
    input logic enqueue_blocked,
    // A quarantined VOQ keeps its length until the reclaim clears it
    input logic [NUM_VOQ-1:0] frozen
);

  // A ready VOQ is picked within this many cycles: a round of the walker over
  // every VOQ at one pick per slot, with room for pops and full FIFOs
  localparam int unsigned RELEASE_BOUND = 8 * NUM_VOQ + 64;
  localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 1);

  logic [NUM_VOQ-1:0][WAIT_W-1:0] ready_wait;

  for (genvar v = 0; v < NUM_VOQ; v++) begin : g_voq
    // Claims never pass the multicast cells enqueued for the output
    claims_behind_cells :
    assert property (@(posedge clk) disable iff (!rst_n) reached(enqueued[v], claimed[v]))
    else
      $error("mcq_ingress_order: VOQ %0d has %0d claims for %0d cells", v, claimed[v], enqueued[v]);

    released_in_queue :
    assert property (@(posedge clk) disable iff (!rst_n || frozen[v]) released[v] <= voq_len[v])
    else $error("mcq_ingress_order: VOQ %0d released %0d of %0d cells", v, released[v], voq_len[v]);

    // An unblocked VOQ has every cell released, a blocked one has its frontier
    unblocked_all_released :
    assert property (@(posedge clk) disable iff (!rst_n || frozen[v]) !blocked[v] |-> released[v] == voq_len[v])
    else $error("mcq_ingress_order: VOQ %0d unblocked with unreleased cells", v);

    blocked_has_frontier :
    assert property (@(posedge clk) disable iff (!rst_n || frozen[v])
        blocked[v] && !moving[v] |-> released[v] < voq_len[v])
    else $error("mcq_ingress_order: VOQ %0d blocked without an unreleased cell", v);

    moving_is_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) moving[v] |-> blocked[v])
    else $error("mcq_ingress_order: VOQ %0d moving while unblocked", v);

    always_ff @(posedge clk) begin
      if (!rst_n || !ready[v]) begin
        ready_wait[v] <= '0;
      end else if (32'(ready_wait[v]) < RELEASE_BOUND) begin
        ready_wait[v] <= ready_wait[v] + 1'b1;
      end
    end

    ready_released :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(ready_wait[v]) < RELEASE_BOUND)
    else $error("mcq_ingress_order: VOQ %0d ready for %0d cycles", v, RELEASE_BOUND);
  end

  dequeue_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && !frozen[dequeue_voq] |-> released[dequeue_voq] != '0)
  else $error("mcq_ingress_order: dequeue of VOQ %0d without a released cell", dequeue_voq);

  one_direct_increment :
  assert property (@(posedge clk) disable iff (!rst_n) !(enqueue_inc && dequeue_topup))
  else $error("mcq_ingress_order: enqueue and top-up increments in one cycle");

  release_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue_release |-> !enqueue_blocked)
  else $error("mcq_ingress_order: release at enqueue into a blocked VOQ");

endmodule
