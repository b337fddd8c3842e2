// Formal harness of mcq_ingress_order, the order mechanism of one input. The
// harness plays the rest of the input buffer: it commits cells on even
// phases, keeps the exact VOQ lengths, answers the walker's link reads from
// its own link lists, and dequeues released cells on odd phases. Claims and
// removals are free within the multicast cells enqueued. One flow (output,
// class) is watched, and in it one unicast cell picked by the solver at its
// enqueue, which carries its position in the VOQ and the number of older
// multicast cells naming the output as its tag.
module mcq_order_formal
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_t  watch_out,
    input class_t watch_class,
    input logic   watch_cell,

    input logic       commit,
    input logic       cell_mcast,
    input port_t      cell_dest,
    input class_t     cell_class,
    input port_mask_t cell_fanout,
    input ib_addr_t   cell_addr,

    input logic deq,
    input voq_t deq_voq,

    input logic       pop_waiting,
    input logic       claim_valid,
    input class_t     claim_class,
    input port_mask_t claim_outputs,
    input logic       remove_valid,
    input class_t     remove_class,
    input port_mask_t remove_outputs
);

  // Buffer addresses used by the harness, so its link lists stay small. The
  // order unit only stores and compares addresses, so any four will do.
  localparam int unsigned ADDRS = 4;
  localparam int unsigned SLOT_W = $clog2(ADDRS);
  localparam int unsigned TALLY_W = 4;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TALLY_W-1:0] tally_t;

  mcq_sched_count_if count ();

  logic                              enqueue_valid;
  logic                              enqueue_mcast;
  voq_t                              enqueue_voq;
  class_t                            enqueue_class;
  port_mask_t                        enqueue_fanout;
  ib_addr_t                          enqueue_addr;
  barrier_t                          enqueue_barrier;
  len_t         [    NUM_VOQ-1:0]    voq_len;
  logic                              walk_read_valid;
  ib_addr_t                          walk_read_addr;
  logic                              walk_link_used;
  ib_addr_t                          link_next;
  link_fields_t                      link_fields;
  port_mask_t   [NUM_CLASSES-1:0]    order_block;
  port_mask_t   [NUM_CLASSES-1:0]    order_single;
  logic         [  PHASE_W-1:0]      phase;

  mcq_ingress_order u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .enqueue_valid  (enqueue_valid),
      .enqueue_mcast  (enqueue_mcast),
      .enqueue_voq    (enqueue_voq),
      .enqueue_class  (enqueue_class),
      .enqueue_fanout (enqueue_fanout),
      .enqueue_addr   (enqueue_addr),
      .enqueue_barrier(enqueue_barrier),
      .commit_valid   (commit),
      .dequeue_valid  (deq),
      .dequeue_voq    (deq_voq),
      .voq_len        (voq_len),
      .pop_waiting    (pop_waiting),
      .walk_read_valid(walk_read_valid),
      .walk_read_addr (walk_read_addr),
      .walk_link_used (walk_link_used),
      .walk_link_voq  (),
      .link_next      (link_next),
      .link_fields    (link_fields),
      .claim_valid    (claim_valid),
      .claim_class    (claim_class),
      .claim_outputs  (claim_outputs),
      .remove_valid   (remove_valid),
      .remove_class   (remove_class),
      .remove_outputs (remove_outputs),
      .drain_columns  ('0),
      .order_block    (order_block),
      .order_single   (order_single),
      .order_stale    (),
      .frozen         ('0),
      .sync_valid     (1'b0),
      .sync_class     ('0),
      .count          (count)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume_reset_once :
  assume property (@(posedge clk) started != !rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // Commit on odd phases, enqueue stage e0 on the even phase after it
  logic       pending_mcast;
  voq_t       pending_voq;
  class_t     pending_class;
  port_mask_t pending_fanout;
  ib_addr_t   pending_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_valid <= 1'b0;
    end else begin
      enqueue_valid <= commit;
    end
    pending_mcast  <= cell_mcast;
    pending_voq    <= voq_index(cell_dest, cell_class);
    pending_class  <= cell_class;
    pending_fanout <= cell_fanout;
    pending_addr   <= cell_addr;
  end

  assign enqueue_mcast  = pending_mcast;
  assign enqueue_voq    = pending_voq;
  assign enqueue_class  = pending_class;
  assign enqueue_fanout = pending_fanout;
  assign enqueue_addr   = pending_addr;

  // Link lists of the unicast cells, one per VOQ, over the harness addresses
  logic     [  ADDRS-1:0] live;
  slot_t    [  ADDRS-1:0] link_slot;
  barrier_t [  ADDRS-1:0] link_barrier;
  slot_t    [NUM_VOQ-1:0] head_slot;
  slot_t    [NUM_VOQ-1:0] tail_slot;
  logic                   enqueue_unicast;
  slot_t                  enqueue_slot;

  assign enqueue_unicast = enqueue_valid && !enqueue_mcast;
  assign enqueue_slot    = slot_t'(enqueue_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      voq_len <= '0;
      live    <= '0;
    end else begin
      if (enqueue_unicast) begin
        voq_len[enqueue_voq] <= voq_len[enqueue_voq] + 1'b1;
        live[enqueue_slot]   <= 1'b1;
      end
      if (deq) begin
        voq_len[deq_voq]          <= voq_len[deq_voq] - 1'b1;
        live[head_slot[deq_voq]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue_unicast) begin
      tail_slot[enqueue_voq] <= enqueue_slot;
      if (voq_len[enqueue_voq] == '0) begin
        head_slot[enqueue_voq] <= enqueue_slot;
      end else begin
        link_slot[tail_slot[enqueue_voq]]    <= enqueue_slot;
        link_barrier[tail_slot[enqueue_voq]] <= enqueue_barrier;
      end
    end
    if (deq) begin
      head_slot[deq_voq] <= link_slot[head_slot[deq_voq]];
    end
  end

  // The link RAM answers a read in the next cycle
  always_ff @(posedge clk) begin
    link_next   <= ib_addr_t'(link_slot[slot_t'(walk_read_addr)]);
    link_fields <= link_fields_t'(link_barrier[slot_t'(walk_read_addr)]);
  end

  // Cells come on their phases, to free harness addresses, and claims and
  // removals only take multicast cells that were enqueued for the output
  tally_t [NUM_VOQ-1:0] mcast_cells;
  tally_t [NUM_VOQ-1:0] mcast_taken;
  tally_t [NUM_VOQ-1:0] schedulable;
  logic                 environment;

  always_comb begin
    environment = 1'b1;
    if (commit && (!phase[0] || 32'(cell_addr) >= ADDRS)) begin
      environment = 1'b0;
    end
    if (commit && !cell_mcast && live[slot_t'(cell_addr)]) begin
      environment = 1'b0;
    end
    if (commit && enqueue_unicast && slot_t'(cell_addr) == enqueue_slot) begin
      environment = 1'b0;
    end
    if (deq && (phase[0] != 1'b1 || schedulable[deq_voq] == '0)) begin
      environment = 1'b0;
    end
    for (int unsigned v = 0; v < NUM_VOQ; v++) begin
      tally_t taken;
      taken = mcast_taken[v];
      if (claim_valid && claim_class == class_t'(v % NUM_CLASSES) &&
          claim_outputs[v/NUM_CLASSES]) begin
        taken = taken + 1'b1;
      end
      if (remove_valid && remove_class == class_t'(v % NUM_CLASSES) &&
          remove_outputs[v/NUM_CLASSES]) begin
        taken = taken + 1'b1;
      end
      if (taken > mcast_cells[v]) begin
        environment = 1'b0;
      end
    end
  end

  assume_environment :
  assume property (@(posedge clk) !rst_n || environment);

  // Counts per VOQ: multicast cells naming the output, their claims and
  // removals, and the schedulable count built from the increments
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcast_cells <= '0;
      mcast_taken <= '0;
      schedulable <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VOQ; v++) begin
        logic   named;
        tally_t taken;
        named = enqueue_valid && enqueue_mcast && enqueue_class == class_t'(v % NUM_CLASSES) &&
            enqueue_fanout[v/NUM_CLASSES];
        taken = mcast_taken[v];
        if (claim_valid && claim_class == class_t'(v % NUM_CLASSES) &&
            claim_outputs[v/NUM_CLASSES]) begin
          taken = taken + 1'b1;
        end
        if (remove_valid && remove_class == class_t'(v % NUM_CLASSES) &&
            remove_outputs[v/NUM_CLASSES]) begin
          taken = taken + 1'b1;
        end
        mcast_cells[v] <= mcast_cells[v] + tally_t'(named);
        mcast_taken[v] <= taken;
        schedulable[v] <= schedulable[v] + tally_t'(count.inc_valid && count.inc_voq == voq_t'(v))
            - tally_t'(deq && deq_voq == voq_t'(v));
      end
    end
  end

  // The watched flow never changes
  port_t  held_out;
  class_t held_class;
  voq_t   flow;

  always_ff @(posedge clk) begin
    held_out   <= watch_out;
    held_class <= watch_class;
  end

  assume_flow_constant :
  assume property (@(posedge clk) !started ||
                   (watch_out == held_out && watch_class == held_class));

  assign flow = voq_index(held_out, held_class);

  // Events of the watched flow. A release is observed inside the unit: at
  // enqueue, or by a walker pick.
  logic   flow_enqueue;
  logic   flow_release;
  logic   flow_increment;
  logic   flow_dequeue;
  tally_t flow_cells;
  tally_t flow_released;
  tally_t flow_increments;
  tally_t flow_dequeued;
  tally_t flow_taken;

  assign flow_enqueue   = enqueue_unicast && enqueue_voq == flow;
  assign flow_release   = (flow_enqueue && u_order.enqueue_release) || u_order.walk_grant[flow];
  assign flow_increment = count.inc_valid && count.inc_voq == flow;
  assign flow_dequeue   = deq && deq_voq == flow;
  assign flow_taken     = mcast_taken[flow];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_cells      <= '0;
      flow_released   <= '0;
      flow_increments <= '0;
      flow_dequeued   <= '0;
    end else begin
      flow_cells      <= flow_cells + tally_t'(flow_enqueue);
      flow_released   <= flow_released + tally_t'(flow_release);
      flow_increments <= flow_increments + tally_t'(flow_increment);
      flow_dequeued   <= flow_dequeued + tally_t'(flow_dequeue);
    end
  end

  // Claims of the flow up to two cycles ago, which the masks can show
  tally_t taken_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_seen <= '0;
    end else begin
      taken_seen <= flow_taken;
    end
  end

  // The watched cell: its place in the VOQ and the multicast cells ahead of
  // it that name the output
  logic   tracking;
  tally_t cell_place;
  tally_t cell_barrier;
  logic   cell_released;
  logic   cell_gone;
  logic   cell_shown;
  logic   pick;
  logic   cell_release;

  // A walker release in the cycle of the pick is of an older cell
  assign pick = !tracking && flow_enqueue && watch_cell;
  assign cell_release = (pick && u_order.enqueue_release) ||
      (tracking && flow_release && flow_released == cell_place);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking      <= 1'b0;
      cell_released <= 1'b0;
      cell_gone     <= 1'b0;
      cell_shown    <= 1'b0;
    end else if (pick) begin
      tracking      <= 1'b1;
      cell_place    <= flow_cells;
      cell_barrier  <= mcast_cells[flow];
      cell_released <= u_order.enqueue_release;
      cell_shown    <= 1'b0;
    end else if (tracking) begin
      cell_shown <= 1'b1;
      if (cell_release) begin
        cell_released <= 1'b1;
      end
      if (flow_dequeue && flow_dequeued == cell_place) begin
        cell_gone <= 1'b1;
      end
    end
  end

  // Releases follow the VOQ order and its multicast claims: the watched
  // cell is released only once every older multicast cell naming its output
  // has been claimed or removed for it
  release_after_multicast :
  assert property (@(posedge clk) !rst_n || !cell_release ||
                   flow_taken >= (pick ? mcast_cells[flow] : cell_barrier));

  // Nothing is released that was not enqueued, and every release reaches
  // the schedulable count once
  release_enqueued :
  assert property (@(posedge clk) !rst_n || !flow_release ||
                   flow_released < flow_cells + tally_t'(flow_enqueue));

  increment_released :
  assert property (@(posedge clk) !rst_n || !flow_increment || flow_increments < flow_released);

  increment_not_lost :
  assert property (@(posedge clk) !rst_n || flow_released - flow_increments <= tally_t'(3));

  dequeue_released :
  assert property (@(posedge clk) !rst_n || !flow_dequeue || flow_dequeued < flow_released);

  // A younger multicast cell must not pass the watched cell: from two cycles
  // after its enqueue to its dequeue, its output is hidden from multicast
  // heads of its class once the multicast cells ahead of it were taken two
  // cycles earlier or before. Until then an older multicast cell is still at
  // the head of the class queue and keeps younger ones behind it.
  hidden_until_dequeued :
  assert property (@(posedge clk) !rst_n || !tracking || !cell_shown || cell_gone ||
                   taken_seen < cell_barrier ||
                   order_block[held_class][held_out] || order_single[held_class][held_out]);

  // Not vacuous: a watched cell released behind a multicast cell, and one
  // dequeued after being hidden
  cover_released_behind_multicast :
  cover property (@(posedge clk) rst_n && tracking && cell_release && cell_barrier != '0);

  cover_dequeued :
  cover property (@(posedge clk) rst_n && tracking && cell_shown && flow_dequeue &&
                  flow_dequeued == cell_place && cell_barrier != '0);

endmodule
