// Input buffer manager of one port. Four one-port banks hold beat b of every
// cell in bank b, and in each cycle the two planes' read-outs use two banks of
// the phase's parity while the write path uses a bank of the other parity.
// The write path, the allocator, the queue descriptors, the multicast heads,
// the order between unicast and multicast, the read-out and the quarantine
// of queues with a broken link are separate modules joined here.
module mcq_ingress_buffer
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic                     clk,
    input port_t                    port_id,
    input logic                     rst_n,
    // Only the phase parity steers the buffer. The bound checker uses the
    // whole phase to check the issue phases.
    /* verilator lint_off UNUSEDSIGNAL */
    input phase_t                   phase,
    /* verilator lint_on UNUSEDSIGNAL */
          mcq_cfg_if.unit           cfg,
          mcq_cell_if.sink          rx_cell,
          mcq_admit_if.buffer       admit,
          mcq_issue_if.sink         issue,
          mcq_sched_count_if.buffer count,
          mcq_mcast_head_if.buffer  mcast_head,
          mcq_beat_if.src           readout,
          mcq_flush_if.buffer       flush,
          mcq_event_if.buffer_unit  events,
    // Clears admission with the buffer when this port's flush re-initializes it
    output logic                    reinit
);

  localparam int unsigned EVENT_W = 3;

  // Allocation
  logic                                            alloc_ready;
  ib_addr_t                                        alloc_addr;
  logic                                            alloc_take;
  logic                                            first_use;
  logic                                            recycle_valid;
  ib_addr_t                                        recycle_addr;
  logic                                            free_valid;
  ib_addr_t                                        free_addr;
  class_t                                          free_class;
  cell_attr_t                                      free_attr;

  // Write path
  cell_attr_t                                      verdict_attr;
  logic                                            write_valid;
  logic         [     BEAT_W-1:0]                  write_bank;
  ib_addr_t                                        write_addr;
  logic         [BEAT_CODE_W-1:0]                  write_data;
  logic                                            commit_valid;
  commit_t                                         commit;

  // Dequeue and read-out
  logic                                            deq_valid;
  logic                                            deq_plane;
  ib_addr_t                                        deq_addr;
  class_t                                          deq_class;
  cell_attr_t                                      deq_attr;
  logic                                            deq_mcast;
  ref_index_t                                      deq_entry;
  logic         [      BEATS-1:0]                  read_en;
  ib_addr_t     [      BEATS-1:0]                  read_addr;
  logic         [      BEATS-1:0][BEAT_CODE_W-1:0] read_data;

  // Unicast and multicast frees
  logic                                            unicast_free_valid;
  ib_addr_t                                        unicast_free_addr;
  class_t                                          unicast_free_class;
  cell_attr_t                                      unicast_free_attr;
  logic                                            mcast_free_valid;
  ib_addr_t                                        mcast_free_addr;
  class_t                                          mcast_free_class;
  cell_attr_t                                      mcast_free_attr;
  logic                                            done_valid;
  ref_index_t                                      done_entry;

  // Order mechanism
  logic                                            order_enqueue_valid;
  commit_t                                         order_enqueue;
  barrier_t                                        order_barrier;
  logic                                            order_dequeue_valid;
  voq_t                                            order_dequeue_voq;
  len_t         [    NUM_VOQ-1:0]                  voq_len;
  logic                                            walk_read_valid;
  ib_addr_t                                        walk_read_addr;
  logic                                            walk_read_grant;
  logic                                            walk_link_used;
  ib_addr_t                                        link_next;
  link_fields_t                                    link_fields;

  // Multicast heads
  len_t         [    NUM_MCQ-1:0]                  mcast_len;
  logic                                            pop_request;
  ib_addr_t                                        pop_addr;
  logic                                            pop_grant;
  logic                                            pop_link_used;
  logic                                            mcast_tag_clear_valid;
  ib_addr_t                                        mcast_tag_clear_addr;
  logic                                            mcast_issue;
  ref_index_t                                      issue_entry;

  // Quarantine and reclaim
  logic                                            commit_keep;
  logic                                            commit_drop;
  logic         [ IB_COUNT_W-1:0]                  used_limit;
  voq_t                                            walk_link_voq;
  class_t                                          pop_link_class;
  queue_t                                          link_error_queue;
  logic         [ NUM_QUEUES-1:0]                  quarantined;
  logic                                            freeze_valid;
  queue_t                                          freeze_queue;
  logic                                            release_valid;
  queue_t                                          release_queue;
  logic                                            release_voq;
  logic                                            release_mcast;
  logic                                            deq_empty;
  logic                                            tag_port_free;
  logic                                            walk_tag_read;
  logic                                            walk_tag_clear;
  ib_addr_t                                        walk_tag_addr;
  owner_tag_t                                      walk_tag;
  logic                                            attr_port_free;
  logic                                            walk_attr_read;
  ib_addr_t                                        walk_attr_addr;
  logic                                            reclaim_free_valid;
  ib_addr_t                                        reclaim_free_addr;
  class_t                                          reclaim_free_class;
  cell_attr_t                                      reclaim_free_attr;

  // Errors
  logic                                            free_list_corrected;
  logic                                            free_list_uncorrected;
  logic                                            link_corrected;
  logic                                            link_uncorrected;
  logic                                            ecc_corrected;
  logic                                            ecc_uncorrected;
  logic         [    EVENT_W-1:0]                  ptr_corrected_pending;
  logic         [    EVENT_W-1:0]                  ptr_uncorrected_pending;
  ecc_where_t                                      ecc_where;
  ecc_where_t                                      free_list_where;
  ecc_where_t                                      link_where;
  ecc_where_t                                      ptr_where;

  // Port disable flush. Every unit of the buffer is reset in the cycle the
  // flush of this port re-initializes it.
  logic                                            unit_rst_n;
  logic                                            drain_valid;
  voq_t                                            drain_voq;
  logic                                            drain_busy;
  logic                                            drain_free_valid;
  ib_addr_t                                        drain_free_addr;
  class_t                                          drain_free_class;
  port_mask_t                                      drain_columns;
  class_t                                          dequeue_class;
  logic                                            readout_free_valid;
  ib_addr_t                                        readout_free_addr;
  class_t                                          readout_free_class;
  cell_attr_t                                      readout_free_attr;
  class_t                                          flush_drop_class;
  flush_count_t                                    flush_drop_count;
  logic                                            cell_start;
  logic                                            cell_complete;
  logic                                            advance_spent;

  assign verdict_attr.lossless = admit.verdict_lossless;
  assign verdict_attr.credit   = admit.verdict_credit;
  assign verdict_attr.vc       = admit.verdict_vc;
  assign verdict_attr.epoch    = admit.verdict_epoch;

  mcq_ingress_buffer_write u_write (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .phase_odd    (phase[0]),
      .rx_cell      (rx_cell),
      .alloc_ready  (alloc_ready),
      .alloc_addr   (alloc_addr),
      .alloc_take   (alloc_take),
      .recycle_valid(recycle_valid),
      .recycle_addr (recycle_addr),
      .no_buffer    (admit.no_buffer),
      .verdict_valid(admit.verdict_valid),
      .verdict_admit(admit.verdict_admit),
      .verdict_attr (verdict_attr),
      .write_valid  (write_valid),
      .write_bank   (write_bank),
      .write_addr   (write_addr),
      .write_data   (write_data),
      .commit_valid (commit_valid),
      .commit       (commit)
  );

  mcq_ingress_buffer_alloc u_alloc (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .alloc_ready    (alloc_ready),
      .alloc_addr     (alloc_addr),
      .alloc_take     (alloc_take),
      .first_use      (first_use),
      .used_limit     (used_limit),
      .recycle_valid  (recycle_valid),
      .recycle_addr   (recycle_addr),
      .free_valid     (free_valid),
      .free_addr      (free_addr),
      .lost_valid     (admit.lost_valid),
      .ptr_corrected  (free_list_corrected),
      .ptr_uncorrected(free_list_uncorrected),
      .ptr_where      (free_list_where)
  );

  mcq_ingress_buffer_queue u_queue (
      .clk                  (clk),
      .port_id              (port_id),
      .rst_n                (unit_rst_n),
      .issue                (issue),
      .commit_valid         (commit_keep),
      .commit               (commit),
      .tag_clear_valid      (first_use),
      .tag_clear_addr       (alloc_addr),
      .lookup_queue         (admit.lookup_queue),
      .lookup_len           (admit.lookup_len),
      .enqueue_valid        (admit.commit_valid),
      .enqueue_class        (admit.commit_class),
      .order_enqueue_valid  (order_enqueue_valid),
      .order_enqueue        (order_enqueue),
      .order_barrier        (order_barrier),
      .order_dequeue_valid  (order_dequeue_valid),
      .order_dequeue_voq    (order_dequeue_voq),
      .voq_len              (voq_len),
      .walk_read_valid      (walk_read_valid),
      .walk_read_addr       (walk_read_addr),
      .walk_read_grant      (walk_read_grant),
      .walk_link_used       (walk_link_used),
      .mcast_len            (mcast_len),
      .pop_request          (pop_request),
      .pop_addr             (pop_addr),
      .pop_grant            (pop_grant),
      .pop_link_used        (pop_link_used),
      .mcast_tag_clear_valid(mcast_tag_clear_valid),
      .mcast_tag_clear_addr (mcast_tag_clear_addr),
      .issue_addr           (mcast_head.issue_addr),
      .issue_entry          (issue_entry),
      .link_next            (link_next),
      .link_fields          (link_fields),
      .drain_valid          (drain_valid),
      .drain_voq            (drain_voq),
      .drain_busy           (drain_busy),
      .drain_free_valid     (drain_free_valid),
      .drain_free_addr      (drain_free_addr),
      .drain_free_class     (drain_free_class),
      .dequeue_class        (dequeue_class),
      .deq_valid            (deq_valid),
      .deq_plane            (deq_plane),
      .deq_addr             (deq_addr),
      .deq_class            (deq_class),
      .deq_mcast            (deq_mcast),
      .deq_entry            (deq_entry),
      .deq_attr             (deq_attr),
      .ptr_corrected        (link_corrected),
      .ptr_uncorrected      (link_uncorrected),
      .ptr_where            (link_where),
      .walk_link_voq        (walk_link_voq),
      .pop_link_class       (pop_link_class),
      .ptr_uncorrected_queue(link_error_queue),
      .quarantined          (quarantined),
      .deq_empty            (deq_empty),
      .release_valid        (release_valid),
      .release_queue        (release_queue),
      .tag_port_free        (tag_port_free),
      .walk_tag_read        (walk_tag_read),
      .walk_tag_clear       (walk_tag_clear),
      .walk_tag_addr        (walk_tag_addr),
      .walk_tag             (walk_tag),
      .attr_port_free       (attr_port_free),
      .walk_attr_read       (walk_attr_read),
      .walk_attr_addr       (walk_attr_addr)
  );

  mcq_ingress_order u_order (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .enqueue_valid  (order_enqueue_valid),
      .enqueue_mcast  (order_enqueue.mcast),
      .enqueue_voq    (voq_t'(order_enqueue.queue_index)),
      .enqueue_class  (order_enqueue.tclass),
      .enqueue_fanout (order_enqueue.fanout),
      .enqueue_addr   (order_enqueue.addr),
      .enqueue_barrier(order_barrier),
      .commit_valid   (commit_keep),
      .dequeue_valid  (order_dequeue_valid),
      .dequeue_voq    (order_dequeue_voq),
      .voq_len        (voq_len),
      .pop_waiting    (pop_request || mcast_head.advance_valid),
      .walk_read_valid(walk_read_valid),
      .walk_read_addr (walk_read_addr),
      .walk_read_grant(walk_read_grant),
      .walk_link_used (walk_link_used),
      .walk_link_voq  (walk_link_voq),
      .link_next      (link_next),
      .link_fields    (link_fields),
      .claim_valid    (mcast_head.claim_valid),
      .claim_class    (mcast_head.claim_class),
      .claim_outputs  (mcast_head.claim_outputs),
      .remove_valid   (mcast_head.remove_valid),
      .remove_class   (mcast_head.remove_class),
      .remove_outputs (mcast_head.remove_outputs),
      .head_valid     (mcast_head.head_valid),
      .head_residue   (mcast_head.head_residue),
      .drain_columns  (drain_columns),
      .order_block    (mcast_head.order_block),
      .order_single   (mcast_head.order_single),
      .order_stale    (mcast_head.order_stale),
      .frozen         (quarantined[NUM_VOQ-1:0]),
      .sync_valid     (release_mcast),
      .sync_class     (release_queue[CLASS_W-1:0]),
      .count          (count)
  );

  assign mcast_issue = issue.valid && issue.by_input[port_id].valid
      && issue.by_input[port_id].mcast;

  mcq_ingress_buffer_mcast u_mcast (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .enqueue_valid  (order_enqueue_valid),
      .enqueue        (order_enqueue),
      .mcast_len      (mcast_len),
      .head_valid     (mcast_head.head_valid),
      .head_addr      (mcast_head.head_addr),
      .head_fanout    (mcast_head.head_fanout),
      .advance_valid  (mcast_head.advance_valid),
      .advance_class  (mcast_head.advance_class),
      .claim_valid    (mcast_head.claim_valid),
      .claim_class    (mcast_head.claim_class),
      .claim_first    (mcast_head.claim_first),
      .pop_request    (pop_request),
      .pop_addr       (pop_addr),
      .pop_grant      (pop_grant),
      .pop_link_used  (pop_link_used),
      .link_next      (link_next),
      .link_fields    (link_fields),
      .tag_clear_valid(mcast_tag_clear_valid),
      .tag_clear_addr (mcast_tag_clear_addr),
      .issue_valid    (mcast_issue),
      .issue_addr     (mcast_head.issue_addr),
      .issue_entry    (issue_entry),
      .done_valid     (done_valid),
      .done_entry     (done_entry),
      .free_busy      (unicast_free_valid || reclaim_free_valid),
      .free_valid     (mcast_free_valid),
      .free_addr      (mcast_free_addr),
      .free_class     (mcast_free_class),
      .free_attr      (mcast_free_attr),
      .pop_link_class (pop_link_class),
      .pop_link_bad   (link_uncorrected),
      .frozen         (quarantined[NUM_QUEUES-1:NUM_VOQ]),
      .release_valid  (release_mcast),
      .release_class  (release_queue[CLASS_W-1:0])
  );

  mcq_ingress_buffer_read u_read (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .deq_valid      (deq_valid),
      .deq_plane      (deq_plane),
      .deq_addr       (deq_addr),
      .deq_class      (deq_class),
      .deq_mcast      (deq_mcast),
      .deq_entry      (deq_entry),
      .deq_attr       (deq_attr),
      .deq_empty      (deq_empty),
      .read_en        (read_en),
      .read_addr      (read_addr),
      .read_data      (read_data),
      .readout        (readout),
      .free_valid     (readout_free_valid),
      .free_addr      (readout_free_addr),
      .free_class     (readout_free_class),
      .free_attr      (readout_free_attr),
      .done_valid     (done_valid),
      .done_entry     (done_entry),
      .ecc_corrected  (ecc_corrected),
      .ecc_uncorrected(ecc_uncorrected),
      .ecc_where      (ecc_where)
  );

  // Read-out frees fall on even cycles and drain frees on odd ones
  assign unicast_free_valid  = readout_free_valid || drain_free_valid;
  assign unicast_free_addr   = readout_free_valid ? readout_free_addr : drain_free_addr;
  assign unicast_free_class  = readout_free_valid ? readout_free_class : drain_free_class;
  assign unicast_free_attr   = readout_free_valid ? readout_free_attr : deq_attr;

  // Quarantine. A cell that commits for a frozen queue is freed instead of
  // linked, and counted with the reclaimed buffers.
  assign commit_keep   = commit_valid && !quarantined[commit.queue_index];
  assign commit_drop   = commit_valid && quarantined[commit.queue_index];
  assign release_voq   = release_valid && (32'(release_queue) < NUM_VOQ);
  assign release_mcast = release_valid && (32'(release_queue) >= NUM_VOQ);

  mcq_ingress_reclaim u_reclaim (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .error_valid   (link_uncorrected),
      .error_queue   (link_error_queue),
      .quarantined   (quarantined),
      .freeze_valid  (freeze_valid),
      .freeze_queue  (freeze_queue),
      .release_valid (release_valid),
      .release_queue (release_queue),
      .drop_valid    (commit_drop),
      .drop_addr     (commit.addr),
      .drop_class    (commit.tclass),
      .drop_attr     (commit.attr),
      .used_limit    (used_limit),
      .tag_port_free (tag_port_free),
      .tag_read      (walk_tag_read),
      .tag_clear     (walk_tag_clear),
      .tag_addr      (walk_tag_addr),
      .tag_data      (walk_tag),
      .attr_port_free(attr_port_free),
      .attr_read     (walk_attr_read),
      .attr_addr     (walk_attr_addr),
      .attr_data     (deq_attr),
      .free_busy     (unicast_free_valid),
      .free_valid    (reclaim_free_valid),
      .free_addr     (reclaim_free_addr),
      .free_class    (reclaim_free_class),
      .free_attr     (reclaim_free_attr)
  );

  assign count.freeze_valid  = freeze_valid && (32'(freeze_queue) < NUM_VOQ);
  assign count.freeze_voq    = freeze_queue[VOQ_W-1:0];
  assign count.release_valid = release_voq;
  assign count.release_voq   = release_queue[VOQ_W-1:0];

  // Frees: unicast read-outs, then quarantine drops, then multicast cells
  always_comb begin
    free_valid = 1'b1;
    if (unicast_free_valid) begin
      free_addr  = unicast_free_addr;
      free_class = unicast_free_class;
      free_attr  = unicast_free_attr;
    end else if (reclaim_free_valid) begin
      free_addr  = reclaim_free_addr;
      free_class = reclaim_free_class;
      free_attr  = reclaim_free_attr;
    end else begin
      free_valid = mcast_free_valid;
      free_addr  = mcast_free_addr;
      free_class = mcast_free_class;
      free_attr  = mcast_free_attr;
    end
  end

  assign admit.free_valid    = free_valid;
  assign admit.free_class    = free_class;
  assign admit.free_lossless = free_attr.lossless;
  assign admit.free_credit   = free_attr.credit;
  assign admit.free_vc       = free_attr.vc;
  assign admit.free_epoch    = free_attr.epoch;

  // Cells arriving. The header still holds the fanout before the ingress port
  // took out the ports that are down.
  assign cell_start    = rx_cell.beat_valid && rx_cell.beat_sop;
  assign cell_complete = rx_cell.beat_valid && rx_cell.beat_eop && !rx_cell.beat_sop
      && !rx_cell.abort;
  assign advance_spent = mcast_head.head_fanout[mcast_head.advance_class] == '0;

  mcq_ingress_flush u_flush (
      .clk                (clk),
      .port_id            (port_id),
      .rst_n              (rst_n),
      .even_phase         (!phase[0]),
      .flush              (flush),
      .cell_start         (cell_start),
      .cell_start_unicast (!rx_cell.info.mcast),
      .cell_start_dest    (rx_cell.info.dest),
      .cell_start_class   (rx_cell.info.tclass),
      .cell_start_fanout  (rx_cell.beat_data[HDR_FANOUT_LSB+:NUM_PORTS]),
      .cell_fanout        (rx_cell.info.fanout),
      .cell_admitted      (admit.verdict_valid && admit.verdict_admit),
      .cell_complete      (cell_complete),
      .cell_end           (rx_cell.abort || cell_complete),
      .voq_len            (voq_len),
      .mcast_len          (mcast_len),
      .enqueue_valid      (order_enqueue_valid),
      .enqueue_mcast      (order_enqueue.mcast),
      .enqueue_class      (order_enqueue.tclass),
      .enqueue_fanout     (order_enqueue.fanout),
      .dequeue_valid      (order_dequeue_valid),
      .dequeue_class      (dequeue_class),
      .issue_here         (issue.valid && issue.by_input[port_id].valid
          && !issue.by_input[port_id].mcast),
      .drain_valid        (drain_valid),
      .drain_voq          (drain_voq),
      .drain_busy         (drain_busy),
      .drain_drop_valid   (drain_free_valid),
      .drain_drop_class   (drain_free_class),
      .drain_columns      (drain_columns),
      .remove_valid       (mcast_head.remove_valid),
      .remove_class       (mcast_head.remove_class),
      .remove_outputs     (mcast_head.remove_outputs),
      .advance_valid      (mcast_head.advance_valid),
      .advance_class      (mcast_head.advance_class),
      .advance_spent      (advance_spent),
      .release_valid      (release_mcast),
      .release_class      (release_queue[CLASS_W-1:0]),
      .reinit             (reinit),
      .drop_class         (flush_drop_class),
      .drop_count         (flush_drop_count)
  );

  assign unit_rst_n = rst_n && !reinit;

  // Banks. A read has the port whenever it wants it. The write path only
  // writes banks of the other parity, and the checker asserts it.
  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    logic                       bank_write;
    logic                       bank_en;
    ib_addr_t                   bank_addr;
    logic     [BEAT_CODE_W-1:0] bank_wdata;
    logic     [BEAT_CODE_W-1:0] bank_rdata;

    assign bank_write = write_valid && (write_bank == BEAT_W'(b)) && !read_en[b];
    assign bank_en    = bank_write || read_en[b];
    assign bank_addr  = read_en[b] ? read_addr[b] : write_addr;
    assign bank_wdata = write_data;

    mcq_ram_1p #(
        .WIDTH(BEAT_CODE_W),
        .DEPTH(IB_CELLS)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_rdata)
    );

    assign read_data[b] = bank_rdata;
  end

  // Pointer errors can come from the free list and a link in one cycle, so we
  // count them and send one per cycle.
  function automatic logic [EVENT_W-1:0] pending_next(logic [EVENT_W-1:0] pending, logic first,
                                                      logic second);
    logic [EVENT_W:0] sum;
    sum = (EVENT_W + 1)'(pending) + (EVENT_W + 1)'(first) + (EVENT_W + 1)'(second)
        - (EVENT_W + 1)'(pending != '0);
    return sum[EVENT_W] ? '1 : sum[EVENT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_corrected_pending   <= '0;
      ptr_uncorrected_pending <= '0;
    end else begin
      ptr_corrected_pending <= pending_next(
          ptr_corrected_pending, free_list_corrected, link_corrected
      );
      ptr_uncorrected_pending <= pending_next(
          ptr_uncorrected_pending, free_list_uncorrected, link_uncorrected
      );
    end
  end

  // Location of the latest pointer error, the free list's when both report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_where <= '0;
    end else if (free_list_corrected || free_list_uncorrected) begin
      ptr_where <= free_list_where;
    end else if (link_corrected || link_uncorrected) begin
      ptr_where <= link_where;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.buffer <= '0;
    end else begin
      events.buffer.ecc_corrected    <= ecc_corrected;
      events.buffer.ecc_uncorrected  <= ecc_uncorrected;
      events.buffer.ptr_corrected    <= ptr_corrected_pending != '0;
      events.buffer.ptr_uncorrected  <= ptr_uncorrected_pending != '0;
      events.buffer.ecc_where        <= (ecc_corrected || ecc_uncorrected) ? ecc_where : '0;
      events.buffer.ptr_where        <= ptr_where;
      events.buffer.quarantine_drop  <= reclaim_free_valid;
      events.buffer.quarantine_class <= reclaim_free_class;
      events.buffer.flush_count      <= flush_drop_count;
      events.buffer.flush_class      <= flush_drop_class;
    end
  end

endmodule
