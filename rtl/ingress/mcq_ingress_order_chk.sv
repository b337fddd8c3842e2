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
    input logic [NUM_VOQ-1:0] frozen,

    // A drained VOQ counts every cell as released
    input logic [NUM_VOQ-1:0] draining,

    // The multicast queue of a class was reclaimed
    input logic   sync_valid,
    input class_t sync_class
);

  // A ready VOQ is picked within this many cycles: a round of the walker over
  // every VOQ at one pick per slot, with room for pops and full FIFOs
  localparam int unsigned RELEASE_BOUND = 8 * NUM_VOQ + 64;
  localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 1);

  logic [NUM_VOQ-1:0][WAIT_W-1:0] ready_wait;

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (!rst_n || !ready[v]) begin
        ready_wait[v] <= '0;
      end else if (32'(ready_wait[v]) < RELEASE_BOUND) begin
        ready_wait[v] <= ready_wait[v] + 1'b1;
      end
    end
  end

  // Invariants of every VOQ, each gathered into one assertion with the first
  // VOQ that breaks it. One assertion per VOQ would give the 32-port model a
  // scope per VOQ and port, which makes its C++ slow to compile.
  typedef struct packed {
    logic found;
    voq_t voq;
  } voq_where_t;

  voq_where_t over_claimed;
  voq_where_t over_released;
  voq_where_t unblocked_unreleased;
  voq_where_t blocked_empty;
  voq_where_t moving_unblocked;
  voq_where_t ready_stuck;

  always_comb begin
    over_claimed         = '0;
    over_released        = '0;
    unblocked_unreleased = '0;
    blocked_empty        = '0;
    moving_unblocked     = '0;
    ready_stuck          = '0;
    /*verilator unroll_disable*/
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (!reached(enqueued[v], claimed[v]) && !over_claimed.found) begin
        over_claimed = '{1'b1, voq_t'(v)};
      end
      if (!frozen[v] && released[v] > voq_len[v] && !over_released.found) begin
        over_released = '{1'b1, voq_t'(v)};
      end
      if (!frozen[v] && !blocked[v] && released[v] != voq_len[v] && !unblocked_unreleased.found)
      begin
        unblocked_unreleased = '{1'b1, voq_t'(v)};
      end
      if (!frozen[v] && blocked[v] && !moving[v] && released[v] >= voq_len[v] &&
          !blocked_empty.found) begin
        blocked_empty = '{1'b1, voq_t'(v)};
      end
      if (moving[v] && !blocked[v] && !moving_unblocked.found) begin
        moving_unblocked = '{1'b1, voq_t'(v)};
      end
      if (32'(ready_wait[v]) >= RELEASE_BOUND && !ready_stuck.found) begin
        ready_stuck = '{1'b1, voq_t'(v)};
      end
    end
  end

  // Claims never pass the multicast cells enqueued for the output
  claims_behind_cells :
  assert property (@(posedge clk) disable iff (!rst_n) !over_claimed.found)
  else
    $error(
        "mcq_ingress_order: VOQ %0d has %0d claims for %0d cells",
        over_claimed.voq,
        claimed[over_claimed.voq],
        enqueued[over_claimed.voq]
    );

  released_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !over_released.found)
  else
    $error(
        "mcq_ingress_order: VOQ %0d released %0d of %0d cells",
        over_released.voq,
        released[over_released.voq],
        voq_len[over_released.voq]
    );

  // An unblocked VOQ has every cell released, a blocked one has its frontier
  unblocked_all_released :
  assert property (@(posedge clk) disable iff (!rst_n) !unblocked_unreleased.found)
  else
    $error("mcq_ingress_order: VOQ %0d unblocked with unreleased cells", unblocked_unreleased.voq);

  blocked_has_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) !blocked_empty.found)
  else $error("mcq_ingress_order: VOQ %0d blocked without an unreleased cell", blocked_empty.voq);

  moving_is_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !moving_unblocked.found)
  else $error("mcq_ingress_order: VOQ %0d moving while unblocked", moving_unblocked.voq);

  ready_released :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_stuck.found)
  else $error("mcq_ingress_order: VOQ %0d ready for %0d cycles", ready_stuck.voq, RELEASE_BOUND);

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

      // A reclaimed multicast queue takes every cell it named
      if (sync_valid && sync_class == class_t'(v % NUM_CLASSES)) begin
        taken_next[v] = named[v];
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

  // A drain or a quarantine discards the watched cell, which ends the watch
  logic     watch_dropped;

  assign watch_dropped = watching && (draining[watch_voq] || frozen[watch_voq]);
  assign watch_pick = !watching && enqueue_valid && !enqueue_mcast;
  assign voq_release = walk_grant[watch_voq] ||
      (enqueue_valid && !enqueue_mcast && enqueue_voq == watch_voq && enqueue_release);
  assign watch_release = watching && !watch_released && voq_release && watch_unreleased == '0;
  assign watch_dequeue = watching && dequeue_valid && dequeue_voq == watch_voq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (watch_dropped) begin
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
      watch_dequeue && watch_ahead == '0 && !watch_dropped |-> watch_released)
  else $error("mcq_ingress_order: VOQ %0d dequeued a cell before its release", watch_voq);

  hidden_until_dequeued :
  assert property (@(posedge clk) disable iff (!rst_n) watching && !watch_dropped && watch_shown && reached(
      watch_taken, watch_barrier
  ) |-> order_block[watch_voq[CLASS_W-1:0]][watch_voq[VOQ_W-1:CLASS_W]] ||
      order_single[watch_voq[CLASS_W-1:0]][watch_voq[VOQ_W-1:CLASS_W]])
  else $error("mcq_ingress_order: VOQ %0d shown to multicast with a cell waiting", watch_voq);

endmodule
