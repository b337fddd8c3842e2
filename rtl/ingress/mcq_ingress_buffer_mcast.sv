// Multicast heads and reference counts of one input. Each class presents the
// head of its multicast queue, loaded from the enqueue when the queue was
// empty or from the link entry of the previous head when that one leaves.
// A small table holds every cell with claims whose read-out has not ended,
// with its count of such claims and a flag while it is still head, and frees
// the buffer when both are gone. A head that leaves without any claim waits
// in a slot of its class for the free path, and the next head of that class
// is not shown until the slot is empty.
module mcq_ingress_buffer_mcast
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Enqueue stage e0. Its queue index is not needed here.
    input logic    enqueue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t enqueue,
    /* verilator lint_on UNUSEDSIGNAL */

    output len_t [NUM_MCQ-1:0] mcast_len,

    // Heads, claims and head moves
    output class_mask_t                   head_valid,
    output ib_addr_t    [NUM_CLASSES-1:0] head_addr,
    output port_mask_t  [NUM_CLASSES-1:0] head_fanout,
    input  logic                          advance_valid,
    input  class_t                        advance_class,
    input  logic                          claim_valid,
    input  class_t                        claim_class,
    input  logic                          claim_first,

    // Link reads for head pops, answered in the cycle after the grant
    output logic         pop_request,
    output ib_addr_t     pop_addr,
    input  logic         pop_grant,
    output logic         pop_link_used,
    input  ib_addr_t     link_next,
    // At four ports a barrier is wider than the multicast fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_fields_t link_fields,
    /* verilator lint_on UNUSEDSIGNAL */

    // Owner tag clears of heads that leave
    output logic     tag_clear_valid,
    output ib_addr_t tag_clear_addr,

    // Multicast issue: the table entry of the cell read out
    input  logic       issue_valid,
    input  ib_addr_t   issue_addr,
    output ref_index_t issue_entry,

    // End of a multicast read-out
    input logic       done_valid,
    input ref_index_t done_entry,

    // Frees, in cycles the unicast read-out leaves free
    input  logic       free_busy,
    output logic       free_valid,
    output ib_addr_t   free_addr,
    output class_t     free_class,
    output cell_attr_t free_attr,

    // Quarantine: a pop whose link is uncorrectable loads no head, a frozen
    // class shows none, and a released class restarts empty
    output class_t      pop_link_class,
    input  logic        pop_link_bad,
    input  class_mask_t frozen,
    input  logic        release_valid,
    input  class_t      release_class
);

  // A head is shown from the third cycle after its predecessor left, which
  // keeps it behind the order masks (see mcq_ingress_order)
  localparam int unsigned HOLDOFF = 2;
  localparam int unsigned HOLDOFF_W = 2;
  localparam int unsigned FREE_SOURCES = REF_ENTRIES + NUM_CLASSES;

  typedef struct packed {
    logic             valid;
    ib_addr_t         addr;
    class_t           tclass;
    cell_attr_t       attr;
    logic [REF_W-1:0] claims;
    logic             head;
  } ref_entry_t;

  // Heads
  class_mask_t                                              loaded;
  logic          [          NUM_CLASSES-1:0][HOLDOFF_W-1:0] holdoff;
  cell_attr_t    [          NUM_CLASSES-1:0]                head_attr;
  class_mask_t                                              pop_pending;
  class_mask_t                                              pop_pick;
  logic                                                     pop_order_empty;

  // The pop order FIFO holds one entry per class at most
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     pop_order_full;
  logic          [$clog2(NUM_CLASSES+1)-1:0]                pop_order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  class_t                                                   pop_class;
  logic                                                     pop_load;
  class_t                                                   pop_load_class;
  mcast_fields_t                                            pop_fields;
  logic                                                     enqueue_mcast;
  logic                                                     enqueue_load;
  logic                                                     advance_next;

  // Heads left without a claim, waiting to be freed
  class_mask_t                                              orphan;
  ib_addr_t      [          NUM_CLASSES-1:0]                orphan_addr;
  cell_attr_t    [          NUM_CLASSES-1:0]                orphan_attr;

  // Reference table
  ref_entry_t    [          REF_ENTRIES-1:0]                entry;
  class_mask_t                                              head_has_entry;
  ref_index_t    [          NUM_CLASSES-1:0]                head_entry;
  logic                                                     claim_new;
  logic                                                     claim_old;
  ref_index_t                                               alloc_index;
  logic          [          REF_ENTRIES-1:0]                issue_hit;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     alloc_found;
  logic          [          REF_ENTRIES-1:0]                entry_valid;
  logic          [          REF_ENTRIES-1:0][    REF_W-1:0] entry_claims;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free selection, table entries and orphans in turn
  logic          [         FREE_SOURCES-1:0]                free_request;
  logic          [         FREE_SOURCES-1:0]                free_grant;
  logic                                                     entry_wants;
  logic                                                     orphan_turn;
  logic          [          REF_ENTRIES-1:0]                entry_grant;
  class_mask_t                                              orphan_grant;
  class_t                                                   orphan_ptr;

  assign enqueue_mcast = enqueue_valid && enqueue.mcast;
  assign enqueue_load  = enqueue_mcast && (mcast_len[enqueue.tclass] == '0);

  // Lengths: a head leaving with another cell behind it, counting an enqueue
  // of the same class in the same cycle, starts a pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcast_len <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        mcast_len[c] <= mcast_len[c]
            + len_t'(enqueue_mcast && (enqueue.tclass == class_t'(c)))
            - len_t'(advance_valid && (advance_class == class_t'(c)));
        if (release_valid && (release_class == class_t'(c))) begin
          mcast_len[c] <= '0;
        end
      end
    end
  end

  assign advance_next = (mcast_len[advance_class] > len_t'(1))
      || (enqueue_mcast && (enqueue.tclass == advance_class));

  // Pops, one link read per grant, in the order of the advances
  mcq_fifo #(
      .WIDTH(CLASS_W),
      .DEPTH(NUM_CLASSES)
  ) u_pop_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (advance_valid && advance_next),
      .push_data(advance_class),
      .pop      (pop_grant),
      .pop_data (pop_class),
      .empty    (pop_order_empty),
      .full     (pop_order_full),
      .count    (pop_order_count)
  );

  always_comb begin
    pop_pick = '0;
    pop_pick[pop_class] = pop_request;
  end

  assign pop_request = !pop_order_empty;
  assign pop_addr    = head_addr[pop_class];
  assign pop_fields  = link_fields[$bits(mcast_fields_t)-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_load <= 1'b0;
    end else begin
      pop_load <= pop_grant;
    end
  end

  always_ff @(posedge clk) begin
    pop_load_class <= pop_class;
  end

  assign pop_link_used  = pop_load;
  assign pop_link_class = pop_load_class;

  // Head state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded      <= '0;
      holdoff     <= '0;
      pop_pending <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (holdoff[c] != '0) begin
          holdoff[c] <= holdoff[c] - 1'b1;
        end
        if (advance_valid && (advance_class == class_t'(c))) begin
          loaded[c]      <= 1'b0;
          holdoff[c]     <= HOLDOFF_W'(HOLDOFF);
          pop_pending[c] <= advance_next;
        end
        if (pop_grant && pop_pick[c]) begin
          pop_pending[c] <= 1'b0;
        end
        if ((enqueue_load && (enqueue.tclass == class_t'(c)))
            || (pop_load && !pop_link_bad && (pop_load_class == class_t'(c)))) begin
          loaded[c] <= 1'b1;
        end
        if (release_valid && (release_class == class_t'(c))) begin
          loaded[c]      <= 1'b0;
          pop_pending[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (enqueue_load && (enqueue.tclass == class_t'(c))) begin
        head_addr[c]   <= enqueue.addr;
        head_fanout[c] <= enqueue.fanout;
        head_attr[c]   <= enqueue.attr;
      end else if (pop_load && (pop_load_class == class_t'(c))) begin
        head_addr[c]   <= link_next;
        head_fanout[c] <= pop_fields.fanout;
        head_attr[c]   <= pop_fields.attr;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_valid[c] = loaded[c] && (holdoff[c] == '0) && !frozen[c] && !orphan[c];
    end
  end

  assign tag_clear_valid = advance_valid;
  assign tag_clear_addr = head_addr[advance_class];

  // Claims: the first claim of a cell takes a table entry, later first claims
  // of the same head (other matchings) add to it
  assign claim_new = claim_valid && claim_first && !head_has_entry[claim_class];
  assign claim_old = claim_valid && claim_first && head_has_entry[claim_class];

  always_comb begin
    alloc_index = '0;
    alloc_found = 1'b0;
    for (int e = REF_ENTRIES - 1; e >= 0; e--) begin
      if (!entry[e].valid) begin
        alloc_index = ref_index_t'(e);
        alloc_found = 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < REF_ENTRIES; e++) begin
      entry_valid[e]  = entry[e].valid;
      entry_claims[e] = entry[e].claims;
    end
  end

  // Table entry of a multicast issue, by address
  always_comb begin
    issue_entry = '0;
    for (int e = 0; e < REF_ENTRIES; e++) begin
      issue_hit[e] = issue_valid && entry[e].valid && (entry[e].addr == issue_addr);
      if (issue_hit[e]) begin
        issue_entry = issue_entry | ref_index_t'(e);
      end
    end
  end

  // Frees: entries with neither claims nor head, and heads that left with no
  // claim. One per cycle, in cycles without a unicast free. When both kinds
  // wait they take turns, and orphans are taken by round robin over the
  // classes, so no orphan waits behind a stream of others.
  always_comb begin
    for (int e = 0; e < REF_ENTRIES; e++) begin
      free_request[e] = entry[e].valid && !entry[e].head && (entry[e].claims == '0);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      free_request[REF_ENTRIES+c] = orphan[c];
    end
  end

  always_comb begin
    entry_grant = '0;
    for (int e = REF_ENTRIES - 1; e >= 0; e--) begin
      if (free_request[e]) begin
        entry_grant    = '0;
        entry_grant[e] = 1'b1;
      end
    end
  end

  mcq_rr_pick #(
      .N(NUM_CLASSES)
  ) u_orphan_pick (
      .req  (orphan),
      .ptr  (orphan_ptr),
      .grant(orphan_grant)
  );

  assign entry_wants = entry_grant != '0;

  always_comb begin
    free_grant = '0;
    if (!free_busy) begin
      if (entry_wants && !(orphan_turn && (orphan != '0))) begin
        free_grant[REF_ENTRIES-1:0] = entry_grant;
      end else begin
        free_grant[FREE_SOURCES-1:REF_ENTRIES] = orphan_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan_turn <= 1'b0;
      orphan_ptr  <= '0;
    end else if (free_grant != '0) begin
      orphan_turn <= (free_grant[REF_ENTRIES-1:0] != '0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (free_grant[REF_ENTRIES+c]) begin
          orphan_ptr <= class_t'(c + 1);
        end
      end
    end
  end

  always_comb begin
    free_valid = free_grant != '0;
    free_addr  = '0;
    free_class = '0;
    free_attr  = '0;
    for (int e = 0; e < REF_ENTRIES; e++) begin
      if (free_grant[e]) begin
        free_addr  = entry[e].addr;
        free_class = entry[e].tclass;
        free_attr  = entry[e].attr;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (free_grant[REF_ENTRIES+c]) begin
        free_addr  = orphan_addr[c];
        free_class = class_t'(c);
        free_attr  = orphan_attr[c];
      end
    end
  end

  // Table and head links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < REF_ENTRIES; e++) begin
        entry[e].valid <= 1'b0;
      end
      head_has_entry <= '0;
      orphan         <= '0;
    end else begin
      for (int e = 0; e < REF_ENTRIES; e++) begin
        logic add;
        logic drop;
        logic leave;
        add = claim_old && (head_entry[claim_class] == ref_index_t'(e));
        drop = done_valid && (done_entry == ref_index_t'(e));
        leave = advance_valid && head_has_entry[advance_class]
            && (head_entry[advance_class] == ref_index_t'(e));
        if (claim_new && (alloc_index == ref_index_t'(e))) begin
          entry[e].valid  <= 1'b1;
          entry[e].addr   <= head_addr[claim_class];
          entry[e].tclass <= claim_class;
          entry[e].attr   <= head_attr[claim_class];
          entry[e].claims <= REF_W'(1);
          entry[e].head   <= !(advance_valid && (advance_class == claim_class));
        end else begin
          entry[e].claims <= entry[e].claims + REF_W'(add) - REF_W'(drop);
          if (leave) begin
            entry[e].head <= 1'b0;
          end
          if (free_grant[e]) begin
            entry[e].valid <= 1'b0;
          end
        end
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic advance_here;
        logic claim_here;
        advance_here = advance_valid && (advance_class == class_t'(c));
        claim_here   = claim_new && (claim_class == class_t'(c));
        if (advance_here) begin
          head_has_entry[c] <= 1'b0;
        end else if (claim_here) begin
          head_has_entry[c] <= 1'b1;
        end
        if (advance_here && !head_has_entry[c] && !claim_here) begin
          orphan[c] <= 1'b1;
        end else if (free_grant[REF_ENTRIES+c]) begin
          orphan[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (claim_new && (claim_class == class_t'(c))) begin
        head_entry[c] <= alloc_index;
      end
      if (advance_valid && (advance_class == class_t'(c)) && !head_has_entry[c]
          && !(claim_new && (claim_class == class_t'(c)))) begin
        orphan_addr[c] <= head_addr[c];
        orphan_attr[c] <= head_attr[c];
      end
    end
  end

endmodule
