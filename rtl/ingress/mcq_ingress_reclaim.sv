// Quarantine of the queues of one input whose link chain is broken, and the
// reclaim walk that frees their buffers. A queue is frozen in the cycle after
// an uncorrectable error in one of its next pointers. Once no queue has been
// frozen for SETTLE cycles, a walk reads the owner tag of every address the
// bump allocator has handed out, one per spare tag RAM cycle, and frees each
// buffer still tagged for a frozen queue. The queues frozen when the walk
// started are then released one per cycle, and their owners reset them to
// empty. Cells that commit for a frozen queue are freed at once.
module mcq_ingress_reclaim
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Uncorrectable next pointer and the queue that read it
    input logic   error_valid,
    input queue_t error_queue,

    // Quarantine state, and the cycles a queue enters and leaves it
    output logic   [NUM_QUEUES-1:0] quarantined,
    output logic                    freeze_valid,
    output queue_t                  freeze_queue,
    output logic                    release_valid,
    output queue_t                  release_queue,

    // Cells committed for a frozen queue
    input logic       drop_valid,
    input ib_addr_t   drop_addr,
    input class_t     drop_class,
    input cell_attr_t drop_attr,

    // Owner tag and attribute RAM cycles left by the queue logic
    input  logic       [IB_COUNT_W-1:0] used_limit,
    input  logic                        tag_port_free,
    output logic                        tag_read,
    output logic                        tag_clear,
    output ib_addr_t                    tag_addr,
    input  owner_tag_t                  tag_data,
    input  logic                        attr_port_free,
    output logic                        attr_read,
    output ib_addr_t                    attr_addr,
    input  cell_attr_t                  attr_data,

    // Frees, in cycles without a unicast read-out free
    input  logic       free_busy,
    output logic       free_valid,
    output ib_addr_t   free_addr,
    output class_t     free_class,
    output cell_attr_t free_attr
);

  // Matchings in flight issue within 16 cycles of their snapshot and their
  // dequeues reach the queue logic three cycles later, so a queue frozen this
  // long ago has no dead dequeue left when the walk after it ends
  localparam int unsigned SETTLE = 32;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned DROP_DEPTH = 2;
  localparam int unsigned DROP_COUNT_W = $clog2(DROP_DEPTH + 1);

  typedef logic [IB_COUNT_W-1:0] count_t;

  typedef struct packed {
    ib_addr_t   addr;
    class_t     tclass;
    cell_attr_t attr;
  } drop_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_CHECK,
    WALK_CLAIM,
    WALK_FREE,
    WALK_RELEASE
  } walk_state_e;

  // Quarantine
  logic        [  NUM_QUEUES-1:0] covered;
  logic        [  NUM_QUEUES-1:0] covered_next;
  logic                           cover_load;
  logic        [    SETTLE_W-1:0] settle;
  logic                           enter;
  logic                           release_any;
  logic        [  NUM_QUEUES-1:0] release_first;
  logic        [  NUM_QUEUES-1:0] quarantine_next;
  queue_t                         release_pick;
  logic        [  NUM_QUEUES-1:0] next_first;
  queue_t                         next_pick;

  // Walk
  walk_state_e                    state;
  ib_addr_t                       walk_addr;
  count_t                         walk_limit;
  logic                           walk_last;
  logic                           tag_match;
  class_t                         found_class;
  cell_attr_t                     found_attr;
  logic                           found_cleared;
  logic                           found_attr_asked;
  logic                           found_attr_held;
  logic                           attr_read_q;
  logic                           walk_free;

  // Arrival drops
  drop_t                          drop_in;
  drop_t                          drop_head;
  logic                           drop_pop;
  logic                           drop_empty;

  // The drop FIFO takes one cell per four cycles and empties first, and its
  // checker flags a push while full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           drop_full;
  logic        [DROP_COUNT_W-1:0] drop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry
  assign enter = error_valid && !quarantined[error_queue];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_valid <= 1'b0;
      settle       <= '0;
    end else begin
      freeze_valid <= enter;
      if (enter) begin
        settle <= SETTLE_W'(SETTLE);
      end else if (settle != '0) begin
        settle <= settle - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enter) begin
      freeze_queue <= error_queue;
    end
  end

  // Release order: lowest queue first. The pick and its encoding are trees,
  // because a loop over the 264 queues maps onto a chain of that depth. We
  // pick from the next cover set and register the result, so the release
  // leaves this unit from flops. Request aggregation adds logic of its own
  // to it before its registers.
  assign cover_load = (state == WALK_IDLE) && (quarantined != '0) && (settle == '0) && !enter;

  always_comb begin
    covered_next = covered;
    if (cover_load) begin
      covered_next = quarantined;
    end
    if (release_valid) begin
      covered_next = covered & ~release_first;
    end
  end

  mcq_rr_pick #(
      .N(NUM_QUEUES)
  ) u_release_pick (
      .req  (covered_next),
      .ptr  ('0),
      .grant(next_first)
  );

  assign next_pick = queue_of_grant(next_first);

  assign release_valid = (state == WALK_RELEASE) && release_any;
  assign release_queue = release_pick;

  // An entry and a release can meet in one cycle, on different queues or on
  // the same one, which the release then clears
  always_comb begin
    quarantine_next = quarantined;
    if (enter) begin
      quarantine_next[error_queue] = 1'b1;
    end
    if (release_valid) begin
      quarantine_next = quarantine_next & ~release_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarantined   <= '0;
      covered       <= '0;
      release_any   <= 1'b0;
      release_first <= '0;
      release_pick  <= '0;
    end else begin
      quarantined   <= quarantine_next;
      covered       <= covered_next;
      release_any   <= covered_next != '0;
      release_first <= next_first;
      release_pick  <= next_pick;
    end
  end

  // Walk over the addresses below the bump count at its start
  assign walk_last = count_t'(walk_addr) + 1'b1 >= walk_limit;
  assign tag_match = tag_data.valid && quarantined[tag_data.queue_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= WALK_IDLE;
      walk_addr        <= '0;
      walk_limit       <= '0;
      found_cleared    <= 1'b0;
      found_attr_asked <= 1'b0;
      found_attr_held  <= 1'b0;
      attr_read_q      <= 1'b0;
    end else begin
      attr_read_q <= attr_read;
      case (state)
        WALK_IDLE: begin
          if (cover_load) begin
            walk_addr  <= '0;
            walk_limit <= used_limit;
            state      <= (used_limit == '0) ? WALK_RELEASE : WALK_READ;
          end
        end
        WALK_READ: begin
          if (tag_port_free) begin
            state <= WALK_CHECK;
          end
        end
        WALK_CHECK: begin
          found_cleared    <= 1'b0;
          found_attr_asked <= 1'b0;
          found_attr_held  <= 1'b0;
          if (tag_match) begin
            state <= WALK_CLAIM;
          end else if (walk_last) begin
            state <= WALK_RELEASE;
          end else begin
            walk_addr <= walk_addr + 1'b1;
            state     <= WALK_READ;
          end
        end
        WALK_CLAIM: begin
          found_cleared    <= found_cleared || tag_clear;
          found_attr_asked <= found_attr_asked || attr_read;
          found_attr_held  <= found_attr_held || attr_read_q;
          if (found_cleared && found_attr_held) begin
            state <= WALK_FREE;
          end
        end
        WALK_FREE: begin
          if (walk_free) begin
            if (walk_last) begin
              state <= WALK_RELEASE;
            end else begin
              walk_addr <= walk_addr + 1'b1;
              state     <= WALK_READ;
            end
          end
        end
        WALK_RELEASE: begin
          if (!release_any) begin
            state <= WALK_IDLE;
          end
        end
        default: state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == WALK_CHECK) begin
      found_class <= tag_data.queue_index[CLASS_W-1:0];
    end
    if (attr_read_q && state == WALK_CLAIM) begin
      found_attr <= attr_data;
    end
  end

  // The tag is cleared before the buffer is freed, because once freed it can
  // be handed out again and tagged by its next enqueue
  assign tag_read  = (state == WALK_READ) && tag_port_free;
  assign tag_clear = (state == WALK_CLAIM) && !found_cleared && tag_port_free;
  assign tag_addr  = walk_addr;
  assign attr_read = (state == WALK_CLAIM) && !found_attr_asked && attr_port_free;
  assign attr_addr = walk_addr;

  // Arrival drops
  assign drop_in   = '{addr: drop_addr, tclass: drop_class, attr: drop_attr};

  mcq_fifo #(
      .WIDTH($bits(drop_t)),
      .DEPTH(DROP_DEPTH)
  ) u_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (drop_valid),
      .push_data(drop_in),
      .pop      (drop_pop),
      .pop_data (drop_head),
      .empty    (drop_empty),
      .full     (drop_full),
      .count    (drop_count)
  );

  // Frees: arrival drops first, then the walk
  assign drop_pop   = !free_busy && !drop_empty;
  assign walk_free  = !free_busy && drop_empty && (state == WALK_FREE);
  assign free_valid = drop_pop || walk_free;
  assign free_addr  = drop_pop ? drop_head.addr : walk_addr;
  assign free_class = drop_pop ? drop_head.tclass : found_class;
  assign free_attr  = drop_pop ? drop_head.attr : found_attr;

endmodule
