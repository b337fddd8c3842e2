// Queue descriptors and links of one input. Heads, tails and next pointers sit
// in one-read one-write RAMs, and the exact lengths in flops. A dequeue
// updates the length and reads the head in the cycle after its issue, reads
// the head's next pointer in the cycle after that, and writes it back as the
// new head one cycle later. The other plane's dequeue reads the head in that
// same cycle, so we forward the written head to it. Enqueues run on even
// phases and dequeues on odd ones, so the lengths see one update per cycle.
module mcq_ingress_buffer_queue
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic             clk,
    input port_t            port_id,
    input logic             rst_n,
          mcq_issue_if.sink issue,

    // Cells complete in the banks
    input logic    commit_valid,
    input commit_t commit,

    // Addresses handed out by the bump counter
    input logic     tag_clear_valid,
    input ib_addr_t tag_clear_addr,

    // Admission
    input  queue_t                  lookup_queue,
    output logic   [IB_COUNT_W-1:0] lookup_len,
    output logic                    enqueue_valid,
    output class_t                  enqueue_class,

    // Dequeued cells, attributes one cycle later
    output logic       deq_valid,
    output logic       deq_plane,
    output ib_addr_t   deq_addr,
    output class_t     deq_class,
    output cell_attr_t deq_attr,

    // Schedulable counts
    mcq_sched_count_if.buffer count,

    // Link pointer errors
    output logic ptr_corrected,
    output logic ptr_uncorrected,
    output ecc_where_t ptr_where
);

  typedef logic [IB_COUNT_W-1:0] len_t;

  localparam int unsigned TAG_CLEAR_DEPTH = 2;
  localparam int unsigned TAG_CLEAR_COUNT_W = $clog2(TAG_CLEAR_DEPTH + 1);

  localparam len_t SCHED_LIMIT = len_t'(SCHED_COUNT_MAX);

  // Exact lengths
  len_t                               queue_len         [NUM_QUEUES];
  queue_t                             update_queue;
  len_t                               update_len;

  // Dequeue pipeline
  issue_in_t                          issue_sel;
  logic                               s1_valid;
  logic                               s1_plane;
  queue_t                             s1_queue;
  class_t                             s1_class;
  logic                               s1_keep;
  logic                               s1_topup;
  logic                               s1_forward;
  logic                               s2_valid;
  logic                               s2_plane;
  queue_t                             s2_queue;
  class_t                             s2_class;
  logic                               s2_keep;
  ib_addr_t                           s2_head;
  logic                               s3_valid;
  queue_t                             s3_queue;
  ib_addr_t                           s3_next;
  logic                               s3_single;
  logic                               s3_double;

  // Enqueue pipeline
  logic                               e0_valid;
  commit_t                            e0;
  logic                               e0_empty;
  logic                               e0_count;
  logic                               e1_valid;
  ib_addr_t                           e1_addr;
  queue_t                             e1_queue;
  logic                               e1_mcast;
  port_mask_t                         e1_fanout;
  cell_attr_t                         e1_attr;
  logic                               e1_link;

  // Head RAM and forwarding
  logic                               head_read;
  logic                               head_write;
  queue_t                             head_write_queue;
  ib_addr_t                           head_write_addr;
  ib_addr_t                           head_data;
  logic                               head_forward;
  ib_addr_t                           head_forward_addr;

  // Tail, link and per-buffer RAMs
  ib_addr_t                           tail_data;
  logic       [       PTR_CODE_W-1:0] link_write_code;
  logic       [       PTR_CODE_W-1:0] link_read_code;
  logic                               tag_clear_now;
  ib_addr_t                           tag_clear_head;
  logic                               tag_clear_empty;
  logic                               tag_write;
  ib_addr_t                           tag_addr;
  owner_tag_t                         tag_data;

  // Multicast fanout, reference count and owner tag reads belong to the
  // multicast scheduler and the quarantine walk, which are not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  owner_tag_t                         tag_read;
  port_mask_t                         fanout_read;
  logic       [            REF_W-1:0] refcount_read;
  /* verilator lint_on UNUSEDSIGNAL */

  // The first-use clears never fill their FIFO, and its checker flags a push
  // while full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               tag_clear_full;
  logic       [TAG_CLEAR_COUNT_W-1:0] tag_clear_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Schedulable count increments
  logic                               inc_valid;
  voq_t                               inc_voq;

  // Dequeue stage 0: the issue, unicast only until multicast dequeue exists
  assign issue_sel = issue.by_input[port_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue.valid && issue_sel.valid && !issue_sel.mcast;
    end
  end

  always_ff @(posedge clk) begin
    s1_plane <= issue.plane;
    s1_queue <= queue_t'(voq_index(issue_sel.dest, issue_sel.tclass));
    s1_class <= issue_sel.tclass;
  end

  // Lengths: one update per cycle, an enqueue on even phases or a dequeue on
  // odd ones
  assign update_queue = e0_valid ? e0.queue_index : s1_queue;
  assign update_len = queue_len[update_queue];
  assign e0_empty = update_len == '0;
  assign e0_count = !e0.mcast && (update_len < SCHED_LIMIT);
  assign s1_keep = update_len > len_t'(1);
  assign s1_topup = update_len > SCHED_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_len[q] <= '0;
      end
    end else if (e0_valid) begin
      queue_len[update_queue] <= update_len + 1'b1;
    end else if (s1_valid) begin
      queue_len[update_queue] <= update_len - 1'b1;
    end
  end

  assign lookup_len = (32'(lookup_queue) < NUM_QUEUES) ? queue_len[lookup_queue] : '0;

  // Dequeue stage 1: head read, forwarded when the other plane's dequeue writes
  // that head in this cycle (enqueues write heads only on the other parity)
  assign s1_forward = s3_valid && (s3_queue == s1_queue);
  assign head_read  = s1_valid && !s1_forward;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_plane          <= s1_plane;
    s2_queue          <= s1_queue;
    s2_class          <= s1_class;
    s2_keep           <= s1_keep;
    head_forward      <= s1_forward;
    head_forward_addr <= s3_next;
  end

  // Dequeue stage 2: the head goes to the read-out and its next pointer is read
  assign s2_head   = head_forward ? head_forward_addr : head_data;

  assign deq_valid = s2_valid;
  assign deq_plane = s2_plane;
  assign deq_addr  = s2_head;
  assign deq_class = s2_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid && s2_keep;
    end
  end

  always_ff @(posedge clk) begin
    s3_queue <= s2_queue;
  end

  // Dequeue stage 3: the next pointer becomes the head
  mcq_secded_dec #(
      .DATA_W(IB_ADDR_W)
  ) u_link_decode (
      .code      (link_read_code),
      .data      (s3_next),
      .single_err(s3_single),
      .double_err(s3_double)
  );

  assign ptr_corrected   = s3_valid && s3_single;
  assign ptr_uncorrected = s3_valid && s3_double;

  // Error location for the log: the cell whose link was read, and syndrome
  ib_addr_t s3_addr;
  logic [PTR_CODE_W-IB_ADDR_W-1:0] s3_syndrome;

  always_ff @(posedge clk) begin
    s3_addr <= s2_head;
  end

  for (genvar k = 0; k < PTR_CODE_W - IB_ADDR_W - 1; k++) begin : g_syndrome
    localparam ib_addr_t COVER = IB_ADDR_W'(mcq_secded_pkg::cover_mask(IB_ADDR_W, k));

    assign s3_syndrome[k] = ^(link_read_code[IB_ADDR_W-1:0] & COVER) ^ link_read_code[IB_ADDR_W+k];
  end

  assign s3_syndrome[PTR_CODE_W-IB_ADDR_W-1] = ^link_read_code;
  assign ptr_where = '{
          address: ECC_ADDR_W'(s3_addr),
          beat: ECC_RAM_LINK,
          lane: '0,
          syndrome: ECC_SYNDROME_W'(s3_syndrome)
      };

  // Enqueue stage 0 on an even phase: length, head of an empty queue, tail read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e0_valid <= 1'b0;
      e1_valid <= 1'b0;
    end else begin
      e0_valid <= commit_valid;
      e1_valid <= e0_valid;
    end
  end

  always_ff @(posedge clk) begin
    e0        <= commit;
    e1_addr   <= e0.addr;
    e1_queue  <= e0.queue_index;
    e1_mcast  <= e0.mcast;
    e1_fanout <= e0.fanout;
    e1_attr   <= e0.attr;
    e1_link   <= !e0_empty;
  end

  assign enqueue_valid = e0_valid;
  assign enqueue_class = e0.tclass;

  // RAM enables are held off in reset, because until the first reset edge the
  // pipeline flops are arbitrary and could name rows past the last queue.

  // Head writes: enqueues on even phases, dequeues on odd ones
  assign head_write = (e0_valid && e0_empty) || s3_valid;
  assign head_write_queue = e0_valid ? e0.queue_index : s3_queue;
  assign head_write_addr = e0_valid ? e0.addr : s3_next;

  mcq_ram_1r1w #(
      .WIDTH(IB_ADDR_W),
      .DEPTH(NUM_QUEUES)
  ) u_head (
      .clk    (clk),
      .wr_en  (head_write && rst_n),
      .wr_addr(head_write_queue),
      .wr_data(head_write_addr),
      .rd_en  (head_read && rst_n),
      .rd_addr(s1_queue),
      .rd_data(head_data)
  );

  mcq_ram_1r1w #(
      .WIDTH(IB_ADDR_W),
      .DEPTH(NUM_QUEUES)
  ) u_tail (
      .clk    (clk),
      .wr_en  (e1_valid && rst_n),
      .wr_addr(e1_queue),
      .wr_data(e1_addr),
      .rd_en  (e0_valid && rst_n),
      .rd_addr(e0.queue_index),
      .rd_data(tail_data)
  );

  // Enqueue stage 1 on an odd phase: link the old tail, tag the buffer
  mcq_secded_enc #(
      .DATA_W(IB_ADDR_W)
  ) u_link_encode (
      .data(e1_addr),
      .code(link_write_code)
  );

  mcq_ram_1r1w #(
      .WIDTH(PTR_CODE_W),
      .DEPTH(IB_CELLS)
  ) u_link (
      .clk    (clk),
      .wr_en  (e1_valid && e1_link && rst_n),
      .wr_addr(tail_data),
      .wr_data(link_write_code),
      .rd_en  (s2_valid && s2_keep && rst_n),
      .rd_addr(s2_head),
      .rd_data(link_read_code)
  );

  // Admission fields of each buffer, read back at dequeue
  mcq_ram_1r1w #(
      .WIDTH($bits(cell_attr_t)),
      .DEPTH(IB_CELLS)
  ) u_attr (
      .clk    (clk),
      .wr_en  (e1_valid && rst_n),
      .wr_addr(e1_addr),
      .wr_data(e1_attr),
      .rd_en  (s2_valid && rst_n),
      .rd_addr(s2_head),
      .rd_data(deq_attr)
  );

  // Owner tags: set at enqueue, cleared at dequeue, and cleared when the bump
  // counter hands out an address for the first time since reset. A later
  // reclaim walk must only look at addresses below the bump counter, because
  // only those have had a tag written since the last reset. The tags above it
  // are left from before the reset. The first-use clear waits for a cycle in
  // which neither an enqueue nor a dequeue writes a tag, which comes within
  // four cycles and before the cell itself can be enqueued, so the walk must
  // also wait while a clear is pending.
  mcq_fifo #(
      .WIDTH(IB_ADDR_W),
      .DEPTH(TAG_CLEAR_DEPTH)
  ) u_tag_clear (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tag_clear_valid),
      .push_data(tag_clear_addr),
      .pop      (tag_clear_now),
      .pop_data (tag_clear_head),
      .empty    (tag_clear_empty),
      .full     (tag_clear_full),
      .count    (tag_clear_count)
  );

  assign tag_clear_now = !tag_clear_empty && !e1_valid && !s2_valid;
  assign tag_write = e1_valid || s2_valid || tag_clear_now;
  assign tag_addr = e1_valid ? e1_addr : s2_valid ? s2_head : tag_clear_head;
  assign tag_data.valid = e1_valid;
  assign tag_data.queue_index = e1_valid ? e1_queue : s2_queue;

  mcq_ram_1p #(
      .WIDTH($bits(owner_tag_t)),
      .DEPTH(IB_CELLS)
  ) u_owner_tag (
      .clk  (clk),
      .en   (tag_write && rst_n),
      .we   (tag_write && rst_n),
      .addr (tag_addr),
      .wdata(tag_data),
      .rdata(tag_read)
  );

  // Multicast fanout and reference count. The count starts at one for the
  // queue's own reference, which stands for the head reference once the cell
  // reaches the head.
  mcq_ram_1p #(
      .WIDTH(NUM_PORTS),
      .DEPTH(IB_CELLS)
  ) u_fanout (
      .clk  (clk),
      .en   (e1_valid && e1_mcast),
      .we   (e1_valid && e1_mcast),
      .addr (e1_addr),
      .wdata(e1_fanout),
      .rdata(fanout_read)
  );

  mcq_ram_1p #(
      .WIDTH(REF_W),
      .DEPTH(IB_CELLS)
  ) u_refcount (
      .clk  (clk),
      .en   (e1_valid && e1_mcast),
      .we   (e1_valid && e1_mcast),
      .addr (e1_addr),
      .wdata(REF_W'(1)),
      .rdata(refcount_read)
  );

  // Schedulable count increments: a commit below the saturation limit, or an
  // issue that leaves the length at or above it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_valid <= 1'b0;
    end else begin
      inc_valid <= (e0_valid && e0_count) || (s1_valid && s1_topup);
    end
  end

  always_ff @(posedge clk) begin
    inc_voq <= voq_t'(update_queue);
  end

  assign count.inc_valid = inc_valid;
  assign count.inc_voq   = inc_voq;

endmodule
