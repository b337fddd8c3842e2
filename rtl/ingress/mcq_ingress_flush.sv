// Input buffer part of a port disable. When the flush of this input's own
// port is requested, we wait until no cell is still being written, count every
// queued cell per class and clear the whole buffer in one cycle. For every
// other flushed port we drain its column of VOQs through the dequeue path in
// the even cycles that carry no unicast issue for this input, and count each
// drained cell. Request aggregation leaves such a cycle in every few
// matchings while a flush lasts. Outputs taken from multicast cells because
// their port is down are counted here too, both those the ingress port strips
// from the fanout of an arriving cell (once its last beat is in) and those
// the multicast scheduler removes from a head. The counts are kept per class
// and sent one class per cycle, each as a whole count, so the count after a
// clear takes one cycle per class. A done bit rises once its part is finished
// and every count has been sent.
module mcq_ingress_flush
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic  clk,
    input port_t port_id,
    input logic  rst_n,
    input logic  even_phase,

    mcq_flush_if.buffer flush,

    // Cells arriving from the ingress port
    input logic       cell_start,
    input logic       cell_start_unicast,
    input port_t      cell_start_dest,
    input class_t     cell_start_class,
    input port_mask_t cell_start_fanout,
    input port_mask_t cell_fanout,
    input logic       cell_admitted,
    input logic       cell_complete,
    input logic       cell_end,

    // Queue contents
    input len_t       [NUM_VOQ-1:0] voq_len,
    input len_t       [NUM_MCQ-1:0] mcast_len,
    input logic                     enqueue_valid,
    input logic                     enqueue_mcast,
    input class_t                   enqueue_class,
    input port_mask_t               enqueue_fanout,
    input logic                     dequeue_valid,
    input class_t                   dequeue_class,

    // Drain through the dequeue path
    // A unicast issue for this input, which takes the dequeue stage
    input  logic       issue_here,
    output logic       drain_valid,
    output voq_t       drain_voq,
    input  logic       drain_busy,
    input  logic       drain_drop_valid,
    input  class_t     drain_drop_class,
    output port_mask_t drain_columns,

    // Outputs removed from multicast residues, heads that leave, and the
    // release of a quarantined multicast queue, which empties it
    input logic       remove_valid,
    input class_t     remove_class,
    input port_mask_t remove_outputs,
    input logic       advance_valid,
    input class_t     advance_class,
    input logic       advance_spent,
    input logic       release_valid,
    input class_t     release_class,

    // Clear of the whole buffer and of admission
    output logic reinit,

    // Flush drops, a count of one class per cycle, zero when none
    output class_t       drop_class,
    output flush_count_t drop_count
);

  // Cycles from the last beat of a cell to its length update, with margin
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned PENDING_W = IB_COUNT_W + 2;
  localparam int unsigned REMOVED_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned SEND_MAX = (1 << FLUSH_COUNT_W) - 1;

  typedef logic [PENDING_W-1:0] pending_t;

  typedef enum logic [1:0] {
    OWN_IDLE,
    OWN_WAIT,
    OWN_COUNT,
    OWN_DONE
  } own_state_e;

  // Requests
  port_mask_t                    request;
  port_mask_t                    own_bit;
  own_state_e                    own_state;
  logic                          own_pending;
  port_mask_t                    done;

  // Cells on their way in
  logic                          open_valid;
  logic                          open_unicast;
  port_t                         open_dest;
  class_t                        open_class;
  port_mask_t                    open_fanout;
  port_mask_t                    arrival_stripped;
  logic                          open_admitted;
  logic                          stripped_valid;
  class_t                        stripped_class;
  logic        [  REMOVED_W-1:0] stripped_count;
  logic        [   SETTLE_W-1:0] settle_any;
  logic        [   SETTLE_W-1:0] settle_flushed;
  logic                          write_quiet;
  logic                          column_quiet;

  // Unicast cells per class, and multicast cells queued with no output left
  len_t        [NUM_CLASSES-1:0] class_cells;
  len_t        [NUM_CLASSES-1:0] spent_cells;
  len_t        [NUM_CLASSES-1:0] mcast_live;

  // Drain choice
  logic        [    NUM_VOQ-1:0] drain_want;
  logic        [    NUM_VOQ-1:0] drain_grant;
  voq_t                          drain_ptr;
  port_mask_t                    column_empty;

  // Removals
  logic                          removed_valid;
  class_t                        removed_class;
  port_mask_t                    removed_outputs;
  logic        [  REMOVED_W-1:0] removed_count;

  // Counts waiting to be sent
  pending_t    [NUM_CLASSES-1:0] pending;
  class_mask_t                   pending_any;
  class_mask_t                   send_pick;
  pending_t    [NUM_CLASSES-1:0] send_amount;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
    end else begin
      request <= flush.request;
    end
  end

  assign own_bit = port_mask_t'(1) << port_id;

  // Cells on their way in. A unicast cell whose first beat came before the
  // disable still completes, so the last part of the flush waits until such
  // a cell has reached its queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid     <= 1'b0;
      settle_any     <= '0;
      settle_flushed <= '0;
    end else begin
      if (cell_start) begin
        open_valid <= 1'b1;
      end else if (cell_end) begin
        open_valid <= 1'b0;
      end

      if (cell_end && open_valid) begin
        settle_any <= SETTLE_W'(SETTLE);
      end else if (settle_any != '0) begin
        settle_any <= settle_any - 1'b1;
      end

      if (cell_end && open_valid && open_unicast && request[open_dest]) begin
        settle_flushed <= SETTLE_W'(SETTLE);
      end else if (settle_flushed != '0) begin
        settle_flushed <= settle_flushed - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_start) begin
      open_unicast <= cell_start_unicast;
      open_dest    <= cell_start_dest;
      open_class   <= cell_start_class;
      open_fanout  <= cell_start_unicast ? '0 : cell_start_fanout;
    end
  end

  // Outputs stripped from a multicast cell at arrival count once the cell is
  // admitted and complete. The verdict may come with the last beat.
  assign arrival_stripped = open_fanout & ~cell_fanout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_admitted  <= 1'b0;
      stripped_valid <= 1'b0;
    end else begin
      if (cell_start) begin
        open_admitted <= 1'b0;
      end else if (cell_admitted) begin
        open_admitted <= 1'b1;
      end
      stripped_valid <= cell_complete && open_valid && (open_admitted || cell_admitted)
          && (arrival_stripped != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (cell_complete) begin
      stripped_class <= open_class;
      stripped_count <= REMOVED_W'($countones(arrival_stripped));
    end
  end

  assign write_quiet = !open_valid && (settle_any == '0);
  assign column_quiet = !(open_valid && open_unicast && request[open_dest])
      && (settle_flushed == '0);

  // Unicast cells per class, for the count at re-initialization. Enqueues and
  // dequeues fall in cycles of opposite parity.
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      class_cells <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_cells[c] <= class_cells[c]
            + len_t'(enqueue_valid && !enqueue_mcast && (enqueue_class == class_t'(c)))
            - len_t'(dequeue_valid && (dequeue_class == class_t'(c)));
      end
    end
  end

  // A multicast cell that lost every output during arrival has had each copy
  // counted already, so the clear leaves it out. Such cells leave their queue
  // in order, each as a head with an empty fanout.
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      spent_cells <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        spent_cells[c] <= spent_cells[c]
            + len_t'(enqueue_valid && enqueue_mcast && (enqueue_class == class_t'(c))
                     && (enqueue_fanout == '0))
            - len_t'(advance_valid && advance_spent && (advance_class == class_t'(c)));
        if (release_valid && (release_class == class_t'(c))) begin
          spent_cells[c] <= '0;
        end
      end
    end
  end

  // Own port: re-initialize once nothing is being written or drained
  assign own_pending = (own_state == OWN_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reinit <= 1'b0;
    end else begin
      reinit <= own_pending && write_quiet && !drain_busy && !reinit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_state <= OWN_IDLE;
    end else begin
      case (own_state)
        OWN_IDLE: begin
          if ((request & own_bit) != '0) begin
            own_state <= OWN_WAIT;
          end
        end
        OWN_WAIT: begin
          if (reinit) begin
            own_state <= OWN_COUNT;
          end
        end
        OWN_COUNT: begin
          if (pending_any == '0) begin
            own_state <= OWN_DONE;
          end
        end
        default: begin
          if ((request & own_bit) == '0) begin
            own_state <= OWN_IDLE;
          end
        end
      endcase
    end
  end

  // Other ports: drain their columns, never while our own clear waits
  assign drain_columns = request & ~own_bit & {NUM_PORTS{!own_pending}};

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      drain_want[v] = drain_columns[v/NUM_CLASSES] && (voq_len[v] != '0);
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      column_empty[j] = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (voq_len[j*NUM_CLASSES+c] != '0) begin
          column_empty[j] = 1'b0;
        end
      end
    end
  end

  mcq_rr_pick #(
      .N(NUM_VOQ)
  ) u_drain_pick (
      .req  (drain_want & {NUM_VOQ{even_phase && !issue_here}}),
      .ptr  (drain_ptr),
      .grant(drain_grant)
  );

  assign drain_valid = drain_grant != '0;
  assign drain_voq   = voq_of(drain_grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_ptr <= '0;
    end else if (drain_valid) begin
      drain_ptr <= drain_voq + 1'b1;
    end
  end

  // Removed outputs, counted one cycle after they arrive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      removed_valid <= 1'b0;
    end else begin
      removed_valid <= remove_valid;
    end
  end

  always_ff @(posedge clk) begin
    removed_class   <= remove_class;
    removed_outputs <= remove_outputs;
  end

  assign removed_count = REMOVED_W'($countones(removed_outputs));

  // Counts per class, sent lowest class first
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pending_any[c] = pending[c] != '0;
      mcast_live[c]  = mcast_len[c] - spent_cells[c];
    end
  end

  assign send_pick = pending_any & ~(pending_any - 1'b1);

  // A count above what one event carries is sent over several cycles
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      send_amount[c] = (pending[c] > pending_t'(SEND_MAX)) ? pending_t'(SEND_MAX) : pending[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pending[c] <= pending[c] - (send_pick[c] ? send_amount[c] : '0)
            + (reinit ? pending_t'(class_cells[c]) + pending_t'(mcast_live[c]) : '0)
            + pending_t'(drain_drop_valid && (drain_drop_class == class_t'(c)))
            + ((removed_valid && (removed_class == class_t'(c))) ? pending_t'(removed_count) : '0)
            + ((stripped_valid && (stripped_class == class_t'(c))) ? pending_t'(stripped_count) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_class <= '0;
      drop_count <= '0;
    end else begin
      drop_class <= '0;
      drop_count <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (send_pick[c]) begin
          drop_class <= class_t'(c);
          drop_count <= FLUSH_COUNT_W'(send_amount[c]);
        end
      end
    end
  end

  // Done per port, held until its request falls. A drained column is done
  // when it is empty, nothing is on its way into it and every count is sent.
  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (port_t'(q) == port_id) begin
        done[q] = (own_state == OWN_DONE) && request[q];
      end else begin
        done[q] = request[q] && drain_columns[q] && column_empty[q] && column_quiet
            && !drain_busy && !removed_valid && (pending_any == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush.buffer_done <= '0;
    end else begin
      flush.buffer_done <= (flush.buffer_done | done) & flush.request;
    end
  end

endmodule
