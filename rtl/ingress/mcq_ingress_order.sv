// Order between the unicast and multicast cells of one input. We count per
// VOQ (output j, class c) the multicast cells enqueued that name j and the
// claims and removals of j, and a unicast cell joins its VOQ's schedulable
// count only once the claims have reached the count it saw at enqueue (its
// barrier). A VOQ holding unreleased cells keeps the first of them, the
// frontier, with its barrier in flops and its address in a small RAM, and a
// round-robin walker releases ready frontiers one per step, following the
// link RAM on its spare reads to the next frontier.
//
// A frontier exactly one claim short of its barrier, while the head of its
// class still names the output, is released conditionally. The VOQ keeps such
// cells as a group (count, barrier, valid), which request aggregation offers
// only behind the head's claim. The group turns ordinary as a level, once the
// claims reach its barrier, and a drain or a quarantine drops it.
//
// Walker pipeline: pick a ready VOQ, count its frontier as released and read
// its address (P), read the frontier's link entry, or unblock the VOQ if that
// was its last unreleased cell (Q), install the next cell and its barrier
// (D). A VOQ is not ready from P to D, so one VOQ is released at most every
// three cycles. Stage Q holds while a dequeue, a head pop or an enqueue takes
// the link read, and P waits behind it.
//
// Link RAM read budget per slot: one enqueue link write, up to two dequeue
// reads on the even phases, and the rest shared by the walker and the
// multicast head pops. Apart from removals of disabled ports, a pop follows a
// claim, and a claim means that the input sends no unicast cell in that
// matching, so dequeues and pops together take about two reads per slot and
// leave the walker the other two.
module mcq_ingress_order
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Enqueue stage e0, and a commit entering e0 in the next cycle
    input  logic       enqueue_valid,
    input  logic       enqueue_mcast,
    input  voq_t       enqueue_voq,
    input  class_t     enqueue_class,
    input  port_mask_t enqueue_fanout,
    input  ib_addr_t   enqueue_addr,
    output barrier_t   enqueue_barrier,
    input  logic       commit_valid,

    // Unicast dequeue stage s1, and the exact VOQ lengths
    input logic               dequeue_valid,
    input voq_t               dequeue_voq,
    input len_t [NUM_VOQ-1:0] voq_len,

    // Link RAM spare read, answered in the next cycle after its grant
    input  logic         pop_waiting,
    output logic         walk_read_valid,
    output ib_addr_t     walk_read_addr,
    input  logic         walk_read_grant,
    output logic         walk_link_used,
    output voq_t         walk_link_voq,
    input  ib_addr_t     link_next,
    // Only the barrier part of the link fields is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_fields_t link_fields,
    /* verilator lint_on UNUSEDSIGNAL */

    // Claims and removals from the multicast scheduler
    input logic       claim_valid,
    input class_t     claim_class,
    input port_mask_t claim_outputs,
    input logic       remove_valid,
    input class_t     remove_class,
    input port_mask_t remove_outputs,

    // Multicast heads and the outputs still to be claimed for each
    input class_mask_t                   head_valid,
    input port_mask_t  [NUM_CLASSES-1:0] head_residue,

    // Columns drained by a port disable
    input port_mask_t drain_columns,

    output port_mask_t [NUM_CLASSES-1:0] order_block,
    output port_mask_t [NUM_CLASSES-1:0] order_single,
    output port_mask_t [NUM_CLASSES-1:0] order_stale,

    // Quarantined VOQs hold no released cell and no frontier. The reclaim of
    // a multicast queue ends by counting every lost cell as claimed.
    input logic   [NUM_VOQ-1:0] frozen,
    input logic                 sync_valid,
    input class_t               sync_class,

    mcq_sched_count_if.buffer count
);

  localparam len_t SCHED_LIMIT = len_t'(SCHED_COUNT_MAX);

  // A group is never larger than the schedulable count limit
  typedef logic [SCHED_COUNT_W-1:0] group_t;
  localparam int unsigned INC_DEPTH = 2;
  localparam int unsigned INC_COUNT_W = $clog2(INC_DEPTH + 1);

  // Counts per VOQ
  barrier_t [    NUM_VOQ-1:0] enqueued;
  barrier_t [    NUM_VOQ-1:0] claimed;
  barrier_t [    NUM_VOQ-1:0] claimed_next;
  len_t     [    NUM_VOQ-1:0] released;
  logic     [    NUM_VOQ-1:0] below_limit;

  // Frontiers
  logic     [    NUM_VOQ-1:0] blocked;
  logic     [    NUM_VOQ-1:0] moving;
  logic     [    NUM_VOQ-1:0] moving_cond;
  barrier_t [    NUM_VOQ-1:0] front_barrier;
  logic     [    NUM_VOQ-1:0] ready;

  // Conditional groups
  logic     [    NUM_VOQ-1:0] group_valid;
  group_t   [    NUM_VOQ-1:0] group_count;
  barrier_t [    NUM_VOQ-1:0] group_barrier;
  logic     [    NUM_VOQ-1:0] group_reached;
  logic     [    NUM_VOQ-1:0] group_open;
  logic     [    NUM_VOQ-1:0] one_short;
  logic     [    NUM_VOQ-1:0] advance_now;
  logic     [    NUM_VOQ-1:0] head_names;
  logic     [    NUM_VOQ-1:0] cond_ready;
  logic     [    NUM_VOQ-1:0] promote_want;
  logic     [    NUM_VOQ-1:0] clear_pending;
  logic                       cond_allowed;

  // VOQs drained by a port disable, and the multicast count each drain saw
  logic     [    NUM_VOQ-1:0] draining;
  logic     [    NUM_VOQ-1:0] stale;
  logic     [    NUM_VOQ-1:0] stale_next;
  barrier_t [    NUM_VOQ-1:0] stale_mark;
  barrier_t [    NUM_VOQ-1:0] stale_mark_next;

  // Enqueue decision
  logic                       enqueue_unicast;
  logic                       enqueue_blocked;
  logic                       enqueue_release;
  logic                       enqueue_install;
  logic                       enqueue_inc;

  // Walker
  logic                       walk_go;
  logic     [    NUM_VOQ-1:0] walk_grant;
  logic                       pick_valid;
  voq_t                       pick_voq;
  logic                       pick_inc;
  logic                       pick_cond;
  voq_t                       walk_ptr;
  logic                       q_valid;
  logic                       q_stall;
  logic                       q_held;
  ib_addr_t                   q_held_addr;
  voq_t                       q_voq;
  len_t                       q_unreleased;
  logic                       q_last;
  logic                       d_valid;
  voq_t                       d_voq;

  // Frontier address RAM
  logic                       install_valid;
  voq_t                       install_voq;
  ib_addr_t                   install_addr;
  logic                       front_write;
  voq_t                       front_write_voq;
  ib_addr_t                   front_write_addr;
  logic                       pick_forward;
  logic                       front_read;
  ib_addr_t                   front_data;
  logic                       q_forward;
  ib_addr_t                   q_forward_addr;

  // Schedulable count increments
  logic                       dequeue_topup;
  logic                       inc_direct;
  logic                       inc_push;
  logic                       inc_pop;
  voq_t                       inc_head;
  logic                       inc_empty;
  logic                       inc_full;
  logic                       inc_valid;
  logic                       inc_cond;
  voq_t                       inc_voq;

  // Group events: a promote or a clear, one per cycle, never beside an increment
  logic     [    NUM_VOQ-1:0] event_grant;
  voq_t                       event_ptr;
  logic                       event_any;
  logic                       event_go;
  voq_t                       event_pick;
  logic                       event_pick_clear;
  logic                       event_valid;
  logic                       event_clear;
  voq_t                       event_voq;

  // The FIFO count is for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [INC_COUNT_W-1:0] inc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Enqueue: release at once when nothing unreleased is ahead and every
  // older multicast cell naming the output is claimed for it
  assign enqueue_unicast = enqueue_valid && !enqueue_mcast;
  assign enqueue_barrier = enqueued[enqueue_voq];
  assign enqueue_blocked = blocked[enqueue_voq];
  assign enqueue_release = enqueue_unicast && !enqueue_blocked && reached(
      claimed[enqueue_voq], enqueue_barrier
  );
  assign enqueue_install = enqueue_unicast && !enqueue_blocked && !enqueue_release;
  assign enqueue_inc = enqueue_release && below_limit[enqueue_voq] && !draining[enqueue_voq];

  // Readiness is a level, so a claim that lands in the cycle a frontier is
  // installed is seen in the next cycle
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      draining[v] = drain_columns[v/NUM_CLASSES];
      ready[v] = blocked[v] && !moving[v] && reached(claimed[v], front_barrier[v]) && !draining[v];
      below_limit[v] = released[v] < SCHED_LIMIT;
    end
  end

  // Conditional readiness, also a level: the frontier is one claim short, the
  // head of its class still names the output, and the VOQ's group is either
  // absent or still waiting for that same claim (then it has the same barrier)
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      class_t v_class;
      port_t  v_output;

      v_class = class_t'(v % NUM_CLASSES);
      v_output = port_t'(v / NUM_CLASSES);
      one_short[v] = (claimed[v] + 1'b1) == front_barrier[v];
      advance_now[v] = (claim_valid && (claim_class == v_class) && claim_outputs[v_output])
          || (remove_valid && (remove_class == v_class) && remove_outputs[v_output])
          || (sync_valid && (sync_class == v_class));
      head_names[v] = head_valid[v_class] && head_residue[v_class][v_output];
      group_reached[v] = reached(claimed[v], group_barrier[v]);
      group_open[v] = group_valid[v] && !group_reached[v];
      cond_ready[v] = blocked[v] && !moving[v] && one_short[v] && head_names[v] && below_limit[v]
          && !draining[v] && !frozen[v] && !clear_pending[v] && !(group_valid[v] && group_reached[v]);
      promote_want[v] = group_valid[v] && group_reached[v] && !draining[v] && !frozen[v];
    end
  end

  // Walker stage P. It waits while a dequeue or a head pop needs the link
  // read port in the next cycle, while an enqueue is due (its length update
  // would be missed by stage Q), while stage Q holds, and while the increment
  // FIFO is full.
  assign q_stall = q_valid && !walk_read_grant;
  assign walk_go = !dequeue_valid && !pop_waiting && !commit_valid && !inc_full && !q_stall;

  // A conditional release must reach request aggregation in the next cycle,
  // ahead of any promote of its group, so it is picked only when the
  // increment register is free for it
  assign cond_allowed = inc_empty && !enqueue_valid && !event_any;

  mcq_rr_pick #(
      .N(NUM_VOQ)
  ) u_pick (
      .req  ((ready | (cond_ready & {NUM_VOQ{cond_allowed}})) & {NUM_VOQ{walk_go}}),
      .ptr  (walk_ptr),
      .grant(walk_grant)
  );

  // A claim landing in the pick cycle makes the step ordinary
  assign pick_valid = walk_grant != '0;
  assign pick_voq   = voq_of(walk_grant);
  assign pick_inc   = (walk_grant & below_limit) != '0;
  assign pick_cond  = (walk_grant & ~ready & ~advance_now) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_ptr  <= '0;
      q_valid   <= 1'b0;
      q_forward <= 1'b0;
      q_held    <= 1'b0;
      d_valid   <= 1'b0;
    end else begin
      if (pick_valid) begin
        walk_ptr <= pick_voq + 1'b1;
      end
      q_valid <= pick_valid || q_stall;
      if (pick_valid) begin
        q_forward <= pick_forward;
        q_held    <= 1'b0;
      end else if (q_stall) begin
        q_held <= 1'b1;
      end
      d_valid <= q_valid && walk_read_grant && !q_last;
    end
  end

  // The frontier RAM answers once, so a held stage Q keeps the address
  always_ff @(posedge clk) begin
    if (pick_valid) begin
      q_voq          <= pick_voq;
      q_forward_addr <= install_addr;
    end
    if (q_stall) begin
      q_held_addr <= walk_read_addr;
    end
    d_voq <= q_voq;
  end

  // Frontier addresses. An install is written one cycle after its enqueue,
  // because a walker step (D) can hold the write port in the enqueue cycle.
  // The cycle after an enqueue never has a step, since the walker does not
  // pick while a commit is due. A pick of the VOQ whose install is being
  // written takes the address from the install register instead of the RAM.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_valid <= 1'b0;
    end else begin
      install_valid <= enqueue_install;
    end
  end

  always_ff @(posedge clk) begin
    install_voq  <= enqueue_voq;
    install_addr <= enqueue_addr;
  end

  assign front_write      = install_valid || d_valid;
  assign front_write_voq  = install_valid ? install_voq : d_voq;
  assign front_write_addr = install_valid ? install_addr : link_next;
  assign pick_forward     = install_valid && (pick_voq == install_voq);
  assign front_read       = pick_valid && !pick_forward;

  mcq_ram_1r1w #(
      .WIDTH       (IB_ADDR_W),
      .DEPTH       (NUM_VOQ),
      .FORCE_MACROS(1'b1)
  ) u_front_addr (
      .clk    (clk),
      .wr_en  (front_write && rst_n),
      .wr_addr(front_write_voq),
      .wr_data(front_write_addr),
      .rd_en  (front_read && rst_n),
      .rd_addr(pick_voq),
      .rd_data(front_data)
  );

  // Stage Q: the released count already holds the frontier, so the VOQ has
  // another unreleased cell exactly when its length is larger
  assign walk_read_valid = q_valid;
  assign walk_read_addr  = q_held ? q_held_addr : q_forward ? q_forward_addr : front_data;
  assign walk_link_used  = d_valid;
  assign walk_link_voq   = d_voq;
  assign q_unreleased    = voq_len[q_voq] - released[q_voq];
  assign q_last          = q_unreleased == '0;

  // Claim counts. A reclaim of the class's multicast queue counts every
  // enqueued cell as claimed.
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      logic   claim_hit;
      logic   remove_hit;
      class_t v_class;
      port_t  v_output;

      v_class = class_t'(v % NUM_CLASSES);
      v_output = port_t'(v / NUM_CLASSES);
      claim_hit = claim_valid && (claim_class == v_class) && claim_outputs[v_output];
      remove_hit = remove_valid && (remove_class == v_class) && remove_outputs[v_output];
      if (sync_valid && (sync_class == v_class)) begin
        claimed_next[v] = enqueued[v];
      end else begin
        claimed_next[v] = claimed[v] + barrier_t'(claim_hit) + barrier_t'(remove_hit);
      end
    end
  end

  // Per-VOQ state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueued <= '0;
      claimed  <= '0;
      released      <= '0;
      blocked       <= '0;
      moving        <= '0;
      moving_cond   <= '0;
      group_valid   <= '0;
      group_count   <= '0;
      clear_pending <= '0;
    end else begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        logic   enqueue_hit;
        logic   dequeue_hit;
        logic   last_hit;
        logic   move_hit;
        logic   mcast_hit;
        class_t v_class;
        port_t  v_output;

        v_class = class_t'(v % NUM_CLASSES);
        v_output = port_t'(v / NUM_CLASSES);
        enqueue_hit = enqueue_unicast && (enqueue_voq == voq_t'(v));
        dequeue_hit = dequeue_valid && (dequeue_voq == voq_t'(v));
        last_hit = q_valid && walk_read_grant && q_last && (q_voq == voq_t'(v));
        move_hit = d_valid && (d_voq == voq_t'(v));
        mcast_hit   = enqueue_valid && enqueue_mcast && (enqueue_class == v_class)
            && enqueue_fanout[v_output];

        enqueued[v] <= enqueued[v] + barrier_t'(mcast_hit);
        claimed[v] <= claimed_next[v];
        released[v] <= released[v] + len_t'(enqueue_hit && enqueue_release)
            + len_t'(walk_grant[v]) - len_t'(dequeue_hit);

        if (enqueue_hit && enqueue_install) begin
          blocked[v] <= 1'b1;
        end else if (last_hit) begin
          blocked[v] <= 1'b0;
        end

        if (walk_grant[v]) begin
          moving[v]      <= 1'b1;
          moving_cond[v] <= pick_cond;
        end else if (last_hit || move_hit) begin
          moving[v]      <= 1'b0;
          moving_cond[v] <= 1'b0;
        end

        if (walk_grant[v] && pick_cond) begin
          group_valid[v] <= 1'b1;
          group_count[v] <= group_count[v] + 1'b1;
        end else if (event_go && !event_pick_clear && event_grant[v]) begin
          group_valid[v] <= 1'b0;
          group_count[v] <= '0;
        end

        if (event_go && event_pick_clear && event_grant[v]) begin
          clear_pending[v] <= 1'b0;
        end

        // Quarantine
        if (frozen[v]) begin
          released[v]    <= '0;
          blocked[v]     <= 1'b0;
          moving[v]      <= 1'b0;
          moving_cond[v] <= 1'b0;
        end

        // A drained VOQ counts every cell as released, which a drain then
        // dequeues, and drops its frontier before the cells are freed
        if (draining[v] && !frozen[v]) begin
          released[v]    <= voq_len[v] + len_t'(enqueue_hit) - len_t'(dequeue_hit);
          blocked[v]     <= 1'b0;
          moving[v]      <= 1'b0;
          moving_cond[v] <= 1'b0;
        end

        // Both also drop the conditional group, in the cycle the frontier
        // goes and so before any residue removal can reach its barrier, and
        // request aggregation is told once
        if (draining[v] || frozen[v]) begin
          group_valid[v] <= 1'b0;
          group_count[v] <= '0;
          if (group_valid[v]) begin
            clear_pending[v] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (enqueue_unicast && enqueue_install && (enqueue_voq == voq_t'(v))) begin
        front_barrier[v] <= enqueue_barrier;
      end else if (d_valid && (d_voq == voq_t'(v))) begin
        front_barrier[v] <= link_fields[BARRIER_W-1:0];
      end
      if (walk_grant[v] && pick_cond) begin
        group_barrier[v] <= front_barrier[v];
      end
    end
  end

  // Multicast cells queued when their output is disabled lose that copy for
  // good. While the column drains we note how many multicast cells of each
  // VOQ have named the output, and the mark holds until the claims and
  // removals reach that count. Arrivals after the fall of port_up no longer
  // name the output, so the count stands still while the port is down.
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (draining[v]) begin
        stale_next[v]      = 1'b1;
        stale_mark_next[v] = enqueued[v];
      end else begin
        stale_next[v] = stale[v] && (claimed[v] != stale_mark[v])
            && !(sync_valid && (sync_class == class_t'(v % NUM_CLASSES)));
        stale_mark_next[v] = stale_mark[v];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      stale <= stale_next;
    end
  end

  always_ff @(posedge clk) begin
    stale_mark <= stale_mark_next;
  end

  // The stale mask leaves the unit as a flop, so it is registered from the
  // next values of its terms and shows exactly what the comparison on the
  // current counts would.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_stale <= '0;
    end else begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        order_stale[v%NUM_CLASSES][v/NUM_CLASSES] <= stale_next[v]
            && (claimed_next[v] != stale_mark_next[v]);
      end
    end
  end

  // Order masks, registered. A claim in cycle t moves the counts at the end
  // of t and shows in the masks from t + 2. A new multicast head is shown no
  // earlier than three cycles after the advance, which comes no earlier than
  // the last claim of its predecessor, so a lagging mask never shows an
  // output to a head that an older unicast cell must precede. Every other
  // change that raises a mask (a walker pick, an enqueue) raises it in the
  // same cycle as the state it covers, so a mask can lag only towards hiding.
  // Cells of a group short of its barrier are younger than the head and do
  // not hide it. The engine holds them behind the head's claim instead.
  // Exactly two shown cells with nothing else ahead raise both masks, which
  // the scheduler may pass behind two older matches, and which reads as a
  // plain block to a user that knows only the two single masks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_block  <= '0;
      order_single <= '0;
    end else begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        logic front;
        len_t shown;
        shown = released[v] - (group_open[v] ? len_t'(group_count[v]) : '0);
        front = ready[v] || (moving[v] && !moving_cond[v]);
        order_block[v%NUM_CLASSES][v/NUM_CLASSES] <= front || (shown > len_t'(1));
        order_single[v%NUM_CLASSES][v/NUM_CLASSES] <= !front
            && (shown == len_t'(1) || shown == len_t'(2));
      end
    end
  end

  // Schedulable count increments: a release while the count is below the
  // limit, or a top-up when an issue leaves the released count at or above
  // it. Enqueues (even phases) and dequeues (odd phases) never meet. The
  // walker picks only in cycles without a dequeue, and its increment goes
  // out at once unless an enqueue takes the cycle or older ones wait in the
  // FIFO.
  assign dequeue_topup = dequeue_valid && (released[dequeue_voq] > SCHED_LIMIT)
      && !draining[dequeue_voq];
  assign inc_direct = pick_valid && pick_inc && inc_empty && !enqueue_inc && !event_go;
  assign inc_push = pick_valid && pick_inc && !inc_direct;
  assign inc_pop = !inc_empty && !enqueue_inc && !dequeue_topup && !event_go;

  mcq_fifo #(
      .WIDTH(VOQ_W),
      .DEPTH(INC_DEPTH)
  ) u_inc (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inc_push),
      .push_data(pick_voq),
      .pop      (inc_pop),
      .pop_data (inc_head),
      .empty    (inc_empty),
      .full     (inc_full),
      .count    (inc_count)
  );

  // Plain and conditional increments have a flop each, so that both leave
  // the unit straight from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_valid <= 1'b0;
      inc_cond  <= 1'b0;
    end else begin
      inc_valid <= (enqueue_inc || dequeue_topup || inc_pop || inc_direct)
          && !(inc_direct && pick_cond);
      inc_cond <= inc_direct && pick_cond;
    end
  end

  always_ff @(posedge clk) begin
    inc_voq <= enqueue_inc ? enqueue_voq : dequeue_topup ? dequeue_voq : inc_pop ? inc_head
        : pick_voq;
  end

  assign count.inc_valid      = inc_valid;
  assign count.inc_voq        = inc_voq;
  assign count.cond_inc_valid = inc_cond;
  assign count.cond_inc_voq   = inc_voq;

  // Group events take a cycle that no enqueue or top-up increment needs, ahead
  // of FIFO pops and walker increments. A clear goes before a promote.
  assign event_any = (promote_want | clear_pending) != '0;
  assign event_go  = event_any && !enqueue_inc && !dequeue_topup;

  mcq_rr_pick #(
      .N(NUM_VOQ)
  ) u_event_pick (
      .req  (clear_pending != '0 ? clear_pending : promote_want),
      .ptr  (event_ptr),
      .grant(event_grant)
  );

  assign event_pick       = voq_of(event_grant);
  assign event_pick_clear = clear_pending != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_ptr   <= '0;
      event_valid <= 1'b0;
      event_clear <= 1'b0;
    end else begin
      if (event_go) begin
        event_ptr <= event_pick + 1'b1;
      end
      event_valid <= event_go;
      event_clear <= event_pick_clear;
    end
  end

  always_ff @(posedge clk) begin
    event_voq <= event_pick;
  end

  assign count.cond_promote_valid = event_valid && !event_clear;
  assign count.cond_promote_voq   = event_voq;
  assign count.cond_clear_valid   = event_valid && event_clear;
  assign count.cond_clear_voq     = event_voq;

endmodule
