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
    input class_t sync_class,

    // Frontier addresses: installs at enqueue, walker steps, walker reads
    input logic     enqueue_install,
    input ib_addr_t enqueue_addr,
    input logic     install_valid,
    input logic     step_valid,
    input voq_t     step_voq,
    input ib_addr_t step_addr,
    input logic     walk_read_valid,
    input voq_t     walk_read_voq,
    input ib_addr_t walk_read_addr,
    input logic     walk_read_forward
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

  // A ready VOQ is picked within this many cycles: a round of the walker over
  // every VOQ at one pick per slot, with room for pops and full FIFOs
  localparam int unsigned RELEASE_BOUND = 8 * NUM_VOQ + 64;
  localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 1);

  logic [ WAIT_W-1:0] ready_wait  [NUM_VOQ];
  logic [NUM_VOQ-1:0] ready_stuck;

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (!rst_n || !ready[v]) begin
        ready_wait[v]  <= '0;
        ready_stuck[v] <= 1'b0;
      end else if (32'(ready_wait[v]) < RELEASE_BOUND) begin
        ready_wait[v]  <= ready_wait[v] + 1'b1;
        ready_stuck[v] <= 32'(ready_wait[v]) + 1 >= RELEASE_BOUND;
      end
    end
  end

  // Invariants of every VOQ. A VOQ's invariants depend only on its own counts
  // and flags, so in each cycle we evaluate them again only for the outputs
  // whose VOQs changed any of those since the last cycle, and keep the
  // verdicts of the others in flops. Every VOQ is evaluated in a cycle that
  // follows a reset cycle, which covers the first cycle after every reset.
  barrier_t [NUM_VOQ-1:0] enqueued_q;
  barrier_t [NUM_VOQ-1:0] claimed_q;
  len_t     [NUM_VOQ-1:0] released_q;
  len_t     [NUM_VOQ-1:0] voq_len_q;
  logic     [NUM_VOQ-1:0] blocked_q;
  logic     [NUM_VOQ-1:0] moving_q;
  logic     [NUM_VOQ-1:0] frozen_q;
  logic                   rescan;

  always_ff @(posedge clk) begin
    enqueued_q <= enqueued;
    claimed_q  <= claimed;
    released_q <= released;
    voq_len_q  <= voq_len;
    blocked_q  <= blocked;
    moving_q   <= moving;
    frozen_q   <= frozen;
    rescan     <= !rst_n;
  end

  // Changed bits of the whole arrays first, then one test per output
  barrier_t   [NUM_VOQ-1:0] barrier_change;
  len_t       [NUM_VOQ-1:0] length_change;
  logic       [NUM_VOQ-1:0] flag_change;
  port_mask_t               output_changed;

  assign barrier_change = (enqueued ^ enqueued_q) | (claimed ^ claimed_q);
  assign length_change  = (released ^ released_q) | (voq_len ^ voq_len_q);
  assign flag_change    = (blocked ^ blocked_q) | (moving ^ moving_q) | (frozen ^ frozen_q);

  always_comb begin
    /*verilator unroll_disable*/
    for (int j = 0; j < NUM_PORTS; j++) begin
      output_changed[j] = rescan
          || barrier_change[j*NUM_CLASSES+:NUM_CLASSES] != '0
          || length_change[j*NUM_CLASSES+:NUM_CLASSES] != '0
          || flag_change[j*NUM_CLASSES+:NUM_CLASSES] != '0;
    end
  end

  // Verdicts per VOQ, set where the invariant is broken
  logic [NUM_VOQ-1:0] over_claimed;
  logic [NUM_VOQ-1:0] over_released;
  logic [NUM_VOQ-1:0] unblocked_unreleased;
  logic [NUM_VOQ-1:0] blocked_empty;
  logic [NUM_VOQ-1:0] over_claimed_q;
  logic [NUM_VOQ-1:0] over_released_q;
  logic [NUM_VOQ-1:0] unblocked_unreleased_q;
  logic [NUM_VOQ-1:0] blocked_empty_q;

  always_comb begin
    over_claimed         = over_claimed_q;
    over_released        = over_released_q;
    unblocked_unreleased = unblocked_unreleased_q;
    blocked_empty        = blocked_empty_q;
    /*verilator unroll_disable*/
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (output_changed[j]) begin
        for (int v = j * NUM_CLASSES; v < (j + 1) * NUM_CLASSES; v++) begin
          over_claimed[v] = !reached(enqueued[v], claimed[v]);
          over_released[v] = !frozen[v] && released[v] > voq_len[v];
          unblocked_unreleased[v] = !frozen[v] && !blocked[v] && released[v] != voq_len[v];
          blocked_empty[v] = !frozen[v] && blocked[v] && !moving[v] && released[v] >= voq_len[v];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    over_claimed_q         <= over_claimed;
    over_released_q        <= over_released;
    unblocked_unreleased_q <= unblocked_unreleased;
    blocked_empty_q        <= blocked_empty;
  end

  logic [NUM_VOQ-1:0] moving_unblocked;

  assign moving_unblocked = moving & ~blocked;

  // Lowest VOQ with its bit set, for the messages
  function automatic voq_t first_voq(logic [NUM_VOQ-1:0] found);
    first_voq = '0;
    for (int v = NUM_VOQ - 1; v >= 0; v--) begin
      if (found[v]) begin
        first_voq = voq_t'(v);
      end
    end
  endfunction

  // Claims never pass the multicast cells enqueued for the output
  claims_behind_cells :
  assert property (@(posedge clk) disable iff (!armed) over_claimed == '0)
  else $error("mcq_ingress_order: VOQ %0d has more claims than cells", first_voq(over_claimed));

  released_in_queue :
  assert property (@(posedge clk) disable iff (!armed) over_released == '0)
  else
    $error(
        "mcq_ingress_order: VOQ %0d released more cells than it holds", first_voq(over_released)
    );

  // An unblocked VOQ has every cell released, a blocked one has its frontier
  unblocked_all_released :
  assert property (@(posedge clk) disable iff (!armed) unblocked_unreleased == '0)
  else
    $error(
        "mcq_ingress_order: VOQ %0d unblocked, unreleased cells", first_voq(unblocked_unreleased)
    );

  blocked_has_frontier :
  assert property (@(posedge clk) disable iff (!armed) blocked_empty == '0)
  else
    $error(
        "mcq_ingress_order: VOQ %0d blocked without an unreleased cell", first_voq(blocked_empty)
    );

  moving_is_blocked :
  assert property (@(posedge clk) disable iff (!armed) moving_unblocked == '0)
  else $error("mcq_ingress_order: VOQ %0d moving while unblocked", first_voq(moving_unblocked));

  ready_released :
  assert property (@(posedge clk) disable iff (!armed) ready_stuck == '0)
  else
    $error(
        "mcq_ingress_order: VOQ %0d ready for %0d cycles", first_voq(ready_stuck), RELEASE_BOUND
    );

  dequeue_released :
  assert property (@(posedge clk) disable iff (!armed)
      dequeue_valid && !frozen[dequeue_voq] |-> released[dequeue_voq] != '0)
  else $error("mcq_ingress_order: dequeue of VOQ %0d without a released cell", dequeue_voq);

  one_direct_increment :
  assert property (@(posedge clk) disable iff (!armed) !(enqueue_inc && dequeue_topup))
  else $error("mcq_ingress_order: enqueue and top-up increments in one cycle");

  release_unblocked :
  assert property (@(posedge clk) disable iff (!armed) enqueue_release |-> !enqueue_blocked)
  else $error("mcq_ingress_order: release at enqueue into a blocked VOQ");

  // Order against multicast, on one watched unicast cell at a time. When no
  // cell is watched, the next unicast enqueue is taken, with the multicast
  // cells ahead of it that name its output (counted here, apart from the
  // unit's own counts) and the cells ahead of it in its VOQ. Its release must
  // wait for claims or removals of all those multicast cells, and from two
  // cycles after its enqueue to its dequeue its output stays hidden from
  // multicast heads of its class once the claims up to two cycles earlier
  // have reached it, which is when the registered masks can show them.
  barrier_t named[NUM_VOQ];
  barrier_t taken[NUM_VOQ];

  // A multicast event touches the VOQs of one class, one per output, so the
  // counts are updated only in cycles with an event and only on that class
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        named[v] <= '0;
        taken[v] <= '0;
      end
    end else begin
      if (enqueue_valid && enqueue_mcast) begin
        /*verilator unroll_disable*/
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (enqueue_fanout[j]) begin
            named[voq_index(port_t'(j), enqueue_class)] <=
                named[voq_index(port_t'(j), enqueue_class)] + 1'b1;
          end
        end
      end

      // A claim and a removal of one class and output both count, and a
      // reclaimed multicast queue takes every cell it named
      if (claim_valid || remove_valid || sync_valid) begin
        /*verilator unroll_disable*/
        for (int j = 0; j < NUM_PORTS; j++) begin
          voq_t     claim_voq;
          voq_t     remove_voq;
          voq_t     sync_voq;
          logic     claim_hit;
          logic     remove_hit;
          barrier_t claim_taken;

          claim_voq = voq_index(port_t'(j), claim_class);
          remove_voq = voq_index(port_t'(j), remove_class);
          sync_voq = voq_index(port_t'(j), sync_class);
          claim_hit = claim_valid && claim_outputs[j];
          remove_hit = remove_valid && remove_outputs[j];
          claim_taken = taken[claim_voq] + barrier_t'(claim_hit)
              + barrier_t'(remove_hit && remove_voq == claim_voq);

          if (claim_hit) begin
            taken[claim_voq] <= claim_taken;
          end
          if (remove_hit && !(claim_hit && remove_voq == claim_voq)) begin
            taken[remove_voq] <= taken[remove_voq] + 1'b1;
          end
          if (sync_valid) begin
            taken[sync_voq] <= named[sync_voq];
          end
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
  assert property (@(posedge clk) disable iff (!armed) watch_pick && enqueue_release |-> reached(
      taken[enqueue_voq], named[enqueue_voq]
  ))
  else
    $error("mcq_ingress_order: VOQ %0d released at enqueue ahead of a multicast cell", enqueue_voq);

  release_after_multicast_walk :
  assert property (@(posedge clk) disable iff (!armed) watch_release |-> reached(
      taken[watch_voq], watch_barrier
  ))
  else $error("mcq_ingress_order: VOQ %0d released ahead of a multicast cell", watch_voq);

  dequeue_after_release :
  assert property (@(posedge clk) disable iff (!armed)
      watch_dequeue && watch_ahead == '0 && !watch_dropped |-> watch_released)
  else $error("mcq_ingress_order: VOQ %0d dequeued a cell before its release", watch_voq);

  hidden_until_dequeued :
  assert property (@(posedge clk) disable iff (!armed) watching && !watch_dropped && watch_shown && reached(
      watch_taken, watch_barrier
  ) |-> order_block[watch_voq[CLASS_W-1:0]][watch_voq[VOQ_W-1:CLASS_W]] ||
      order_single[watch_voq[CLASS_W-1:0]][watch_voq[VOQ_W-1:CLASS_W]])
  else $error("mcq_ingress_order: VOQ %0d shown to multicast with a cell waiting", watch_voq);

  // A delayed install has the frontier RAM's write port to itself
  install_without_step :
  assert property (@(posedge clk) disable iff (!armed) install_valid |-> !step_valid)
  else $error("mcq_ingress_order: frontier install and walker step in one cycle");

  // Frontier addresses written at once, as flops would hold them. Every read
  // of the RAM, or of the install it forwards, must return the same address.
  ib_addr_t front_model[NUM_VOQ];
  logic     front_known[NUM_VOQ];

  // An install and a walker step can meet in one cycle, on different VOQs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        front_known[v] <= 1'b0;
      end
    end else begin
      if (step_valid) begin
        front_model[step_voq] <= step_addr;
        front_known[step_voq] <= 1'b1;
      end
      if (enqueue_install) begin
        front_model[enqueue_voq] <= enqueue_addr;
        front_known[enqueue_voq] <= 1'b1;
      end
    end
  end

  front_read_matches :
  assert property (@(posedge clk) disable iff (!armed)
      walk_read_valid |-> front_known[walk_read_voq]
      && walk_read_addr == front_model[walk_read_voq])
  else
    $error(
        "mcq_ingress_order: VOQ %0d frontier read as %0d, written as %0d",
        walk_read_voq,
        walk_read_addr,
        front_model[walk_read_voq]
    );

  front_read_forwarded :
  cover property (@(posedge clk) disable iff (!armed) walk_read_valid && walk_read_forward);

endmodule
