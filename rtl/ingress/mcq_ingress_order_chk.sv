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

    input logic                         enqueue_valid,
    input logic                         enqueue_mcast,
    input voq_t                         enqueue_voq,
    input class_t                       enqueue_class,
    input port_mask_t                   enqueue_fanout,
    input logic       [    NUM_VOQ-1:0] walk_grant,
    input logic                         claim_valid,
    input class_t                       claim_class,
    input port_mask_t                   claim_outputs,
    input logic                         remove_valid,
    input class_t                       remove_class,
    input port_mask_t                   remove_outputs,
    input port_mask_t [NUM_CLASSES-1:0] order_block,
    input port_mask_t [NUM_CLASSES-1:0] order_single,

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

  // Order against multicast, on one watched unicast cell at a time. When no
  // cell is watched, the next unicast enqueue is taken, with the multicast
  // cells ahead of it that name its output (counted here, apart from the
  // unit's own counts) and the cells ahead of it in its VOQ. Its release must
  // wait for claims or removals of all those multicast cells, and from two
  // cycles after its enqueue to its dequeue its output stays hidden from
  // multicast heads of its class once the claims up to two cycles earlier
  // have reached it, which is when the registered masks can show them.
  barrier_t [NUM_VOQ-1:0] named;
  barrier_t [NUM_VOQ-1:0] taken;
  barrier_t [NUM_VOQ-1:0] taken_next;

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      taken_next[v] = taken[v];
      if (claim_valid && claim_class == class_t'(v % NUM_CLASSES) &&
          claim_outputs[v/NUM_CLASSES]) begin
        taken_next[v] = taken_next[v] + 1'b1;
      end
      if (remove_valid && remove_class == class_t'(v % NUM_CLASSES) &&
          remove_outputs[v/NUM_CLASSES]) begin
        taken_next[v] = taken_next[v] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      named <= '0;
      taken <= '0;
    end else begin
      taken <= taken_next;
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (enqueue_valid && enqueue_mcast && enqueue_class == class_t'(v % NUM_CLASSES) &&
            enqueue_fanout[v/NUM_CLASSES]) begin
          named[v] <= named[v] + 1'b1;
        end
      end
    end
  end

  logic     watching;
  voq_t     watch_voq;
  barrier_t watch_barrier;
  len_t     watch_unreleased;
  len_t     watch_ahead;
  logic     watch_released;
  logic     watch_shown;
  barrier_t watch_taken;
  logic     watch_pick;
  logic     watch_release;
  logic     watch_dequeue;
  logic     voq_release;

  assign watch_pick = !watching && enqueue_valid && !enqueue_mcast;
  assign voq_release = walk_grant[watch_voq] ||
      (enqueue_valid && !enqueue_mcast && enqueue_voq == watch_voq && enqueue_release);
  assign watch_release = watching && !watch_released && voq_release && watch_unreleased == '0;
  assign watch_dequeue = watching && dequeue_valid && dequeue_voq == watch_voq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (watch_pick) begin
      watching <= 1'b1;
      watch_voq <= enqueue_voq;
      watch_barrier <= named[enqueue_voq];
      watch_unreleased <= voq_len[enqueue_voq] - released[enqueue_voq] -
          len_t'(walk_grant[enqueue_voq]);
      watch_ahead <= voq_len[enqueue_voq];
      watch_released <= enqueue_release;
      watch_shown <= 1'b0;
    end else if (watching) begin
      watch_shown <= 1'b1;
      if (voq_release && watch_unreleased != '0) begin
        watch_unreleased <= watch_unreleased - 1'b1;
      end
      if (watch_release) begin
        watch_released <= 1'b1;
      end
      if (watch_dequeue) begin
        if (watch_ahead == '0) begin
          watching <= 1'b0;
        end else begin
          watch_ahead <= watch_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    watch_taken <= taken[watch_voq];
  end

  release_after_multicast :
  assert property (@(posedge clk) disable iff (!rst_n) watch_pick && enqueue_release |-> reached(
      taken[enqueue_voq], named[enqueue_voq]
  ))
  else
    $error("mcq_ingress_order: VOQ %0d released at enqueue ahead of a multicast cell", enqueue_voq);

  release_after_multicast_walk :
  assert property (@(posedge clk) disable iff (!rst_n) watch_release |-> reached(
      taken[watch_voq], watch_barrier
  ))
  else $error("mcq_ingress_order: VOQ %0d released ahead of a multicast cell", watch_voq);

  dequeue_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_dequeue && watch_ahead == '0 |-> watch_released)
  else $error("mcq_ingress_order: VOQ %0d dequeued a cell before its release", watch_voq);

  hidden_until_dequeued :
  assert property (@(posedge clk) disable iff (!rst_n) watching && watch_shown && reached(
      watch_taken, watch_barrier
  ) |-> order_block[watch_voq[CLASS_W-1:0]][watch_voq[VOQ_W-1:CLASS_W]] ||
      order_single[watch_voq[CLASS_W-1:0]][watch_voq[VOQ_W-1:CLASS_W]])
  else $error("mcq_ingress_order: VOQ %0d shown to multicast with a cell waiting", watch_voq);

endmodule
