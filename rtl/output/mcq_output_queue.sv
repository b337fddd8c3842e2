// Output queue of one port. Cells arrive from both crossbar planes into four
// one-port banks (bank b holds beat b) and are linked into eight class queues
// over 256 shared cells when their last beat is written. Plane writes fall in
// cycles whose phase parity differs from the bank's, and the egress reads
// bank b in cycles of the bank's own parity, so nothing ever collides. A cell
// is counted from the issue of its matching until it has been read out, and
// that count drives the per-class back-pressure. A port flush empties the
// queue in one cycle and then reports the discarded cells of each class, one
// per class per cycle.
module mcq_output_queue
  import mcq_pkg::*;
(
    input logic                clk,
    input port_t               port_id,
    input logic                rst_n,
    input phase_t              phase,
          mcq_cfg_if.unit      cfg,
          mcq_issue_if.sink    issue,
          mcq_beat_if.dst      xbar,
          mcq_bp_if.oq         bp,
          mcq_oq_egress_if.oq  egress,
          mcq_flush_if.oq      flush,
          mcq_event_if.oq_unit events
);

  localparam int unsigned PLANES = 2;
  localparam int unsigned BANKS = BEATS;
  localparam logic [OQ_COUNT_W-1:0] HEADROOM = OQ_COUNT_W'(OQ_HEADROOM);
  localparam logic [OQ_COUNT_W-1:0] TOTAL_LIMIT = OQ_COUNT_W'(OQ_CELLS - OQ_HEADROOM);

  // Beat b of plane A arrives at phase b + 3 and of plane B at phase b + 1
  localparam logic [PHASE_W-1:0] BANK_OFFSET_A = 2'd1;
  localparam logic [PHASE_W-1:0] BANK_OFFSET_B = 2'd3;

  typedef logic [OQ_COUNT_W-1:0] count_t;
  typedef logic [BEAT_CODE_W-1:0] beat_code_t;

  // Arrival side
  xbar_beat_t [PLANES-1:0] arrive;
  logic [PLANES-1:0][BEAT_W-1:0] arrive_bank;
  beat_code_t [PLANES-1:0] arrive_code;
  oq_addr_t [PLANES-1:0] arrive_addr;
  logic [PLANES-1:0] arrive_start;
  logic [PLANES-1:0] arrive_end;
  oq_addr_t [PLANES-1:0] cell_addr;
  class_t [PLANES-1:0] cell_class;
  logic [PLANES-1:0] cell_poison;

  // Allocation and free list
  count_t bump_count;
  logic bump_done;
  oq_addr_t alloc_addr;
  logic alloc;
  logic free_push;
  oq_addr_t free_push_addr;
  logic free_pop;
  oq_addr_t free_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_empty;
  logic free_full;
  count_t free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completed arrivals
  logic complete;
  logic complete_poison;
  class_t complete_class;
  oq_addr_t complete_addr;
  logic link;
  logic drop;

  // Class queues
  oq_addr_t [NUM_CLASSES-1:0] head;
  oq_addr_t [NUM_CLASSES-1:0] tail;
  count_t [NUM_CLASSES-1:0] linked;
  logic next_write;
  logic next_read;
  oq_addr_t next_rdata;
  logic head_pending;
  class_t head_pending_class;

  // Read-out
  logic read_fire;
  class_t read_class;
  oq_addr_t read_head;
  oq_addr_t read_addr;
  class_t read_cell_class;
  logic [BANKS:1] read_stage;
  logic read_done;

  // Banks
  logic [BANKS-1:0] bank_write_a;
  logic [BANKS-1:0] bank_write_b;
  logic [BANKS-1:0] bank_read;
  beat_code_t [BANKS-1:0] bank_rdata;

  // Reservations
  logic reserve;
  class_t reserve_class;
  logic release_cell;
  class_t release_class;
  count_t [NUM_CLASSES-1:0] count;
  count_t [NUM_CLASSES-1:0] count_next;
  count_t total;
  count_t total_next;
  count_t [NUM_CLASSES-1:0] threshold;

  // Events
  logic ecc_corrected;
  logic ecc_uncorrected;
  ecc_where_t ecc_where;
  logic poison_drop;
  class_t poison_class;
  oq_addr_t decode_addr;

  // Flush
  logic flush_request;
  logic flush_request_seen;
  logic flush_start;
  logic flush_done;
  count_t [NUM_CLASSES-1:0] flush_left;
  class_mask_t flush_drop;
  logic free_rst_n;

  // Plane arrival
  assign arrive = xbar.beat;
  assign arrive_bank[0] = phase + BANK_OFFSET_A;
  assign arrive_bank[1] = phase + BANK_OFFSET_B;

  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    assign arrive_start[p] = arrive[p].valid && arrive[p].sop;
    assign arrive_end[p]   = arrive[p].valid && arrive[p].eop;
    assign arrive_addr[p]  = arrive[p].sop ? alloc_addr : cell_addr[p];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      mcq_secded_enc #(
          .DATA_W(LANE_W)
      ) u_encode (
          .data(arrive[p].data[lane*LANE_W+:LANE_W]),
          .code(arrive_code[p][lane*LANE_CODE_W+:LANE_CODE_W])
      );
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cell_poison[p] <= 1'b0;
      end else if (arrive_start[p]) begin
        cell_poison[p] <= arrive[p].poison;
      end else if (arrive[p].valid) begin
        cell_poison[p] <= cell_poison[p] || arrive[p].poison;
      end
    end

    always_ff @(posedge clk) begin
      if (arrive_start[p]) begin
        cell_addr[p]  <= alloc_addr;
        cell_class[p] <= arrive[p].tclass;
      end
    end
  end

  // Allocation. Never-used addresses go first, then the free list.
  assign bump_done = bump_count[OQ_ADDR_W];
  assign alloc = arrive_start[0] || arrive_start[1];
  assign alloc_addr = bump_done ? free_head : bump_count[OQ_ADDR_W-1:0];
  assign free_pop = alloc && bump_done;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_start) begin
      bump_count <= '0;
    end else if (alloc && !bump_done) begin
      bump_count <= bump_count + 1'b1;
    end
  end

  // Poison drops come on even phases and read-out frees on odd ones, so
  // the free list takes at most one push per cycle.
  assign free_push = drop || read_done;
  assign free_push_addr = drop ? complete_addr : read_addr;

  // A flush empties the free list through its reset, because the bump
  // allocator hands out every address again afterwards
  assign free_rst_n = rst_n && !flush_start;

  mcq_fifo #(
      .WIDTH(OQ_ADDR_W),
      .DEPTH(OQ_CELLS)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (free_rst_n),
      .push     (free_push),
      .push_data(free_push_addr),
      .pop      (free_pop),
      .pop_data (free_head),
      .empty    (free_empty),
      .full     (free_full),
      .count    (free_count)
  );

  // Last beat. Plane A ends on phase 2 and plane B on phase 0.
  assign complete = arrive_end[0] || arrive_end[1];
  assign complete_poison = arrive_end[0] ? (cell_poison[0] || arrive[0].poison)
                                         : (cell_poison[1] || arrive[1].poison);
  assign complete_class = arrive_end[0] ? cell_class[0] : cell_class[1];
  assign complete_addr = arrive_end[0] ? cell_addr[0] : cell_addr[1];
  assign link = complete && !complete_poison;
  assign drop = complete && complete_poison;

  // Read request
  assign read_class = egress.read_class;
  assign read_fire = egress.read_valid && egress.read_ready;
  assign read_head = head[read_class];
  assign read_done = read_stage[BANKS-1];

  // One read at a time, started on an even phase so that bank b is read on
  // phases of parity b
  assign egress.read_ready = rst_n && !phase[0] && !read_stage[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage <= '0;
    end else begin
      read_stage <= {read_stage[BANKS-1:1], read_fire};
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_addr       <= read_head;
      read_cell_class <= read_class;
    end
  end

  // Address of the beat decoded next cycle, for the error log
  always_ff @(posedge clk) begin
    decode_addr <= read_fire ? read_head : read_addr;
  end

  // Next pointers. The head's successor is read on the pop and loaded the
  // cycle after, well before the next read can start. A queue of one cell
  // needs no read, which also keeps the read away from the linking write.
  assign next_write = link && (linked[complete_class] != '0);
  assign next_read  = read_fire && (linked[read_class] > count_t'(1));

  mcq_ram_1r1w #(
      .WIDTH(OQ_ADDR_W),
      .DEPTH(OQ_CELLS)
  ) u_next (
      .clk    (clk),
      .wr_en  (next_write),
      .wr_addr(tail[complete_class]),
      .wr_data(complete_addr),
      .rd_en  (next_read),
      .rd_addr(read_head),
      .rd_data(next_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush_start) begin
      head_pending <= 1'b0;
    end else begin
      head_pending <= next_read;
    end
  end

  always_ff @(posedge clk) begin
    if (next_read) begin
      head_pending_class <= read_class;
    end
  end

  // Queue descriptors
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic link_here;
    logic pop_here;

    assign link_here = link && (complete_class == class_t'(c));
    assign pop_here  = read_fire && (read_class == class_t'(c));

    always_ff @(posedge clk) begin
      if (!rst_n || flush_start) begin
        linked[c] <= '0;
      end else if (link_here && !pop_here) begin
        linked[c] <= linked[c] + 1'b1;
      end else if (pop_here && !link_here) begin
        linked[c] <= linked[c] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (link_here) begin
        tail[c] <= complete_addr;
      end
      if (link_here && ((linked[c] == '0) || (pop_here && (linked[c] == count_t'(1))))) begin
        head[c] <= complete_addr;
      end else if (head_pending && (head_pending_class == class_t'(c))) begin
        head[c] <= next_rdata;
      end
    end

    assign egress.cell_avail[c] = (linked[c] != '0);
  end

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic     enable;
    oq_addr_t address;

    assign bank_write_a[b] = arrive[0].valid && (arrive_bank[0] == BEAT_W'(b));
    assign bank_write_b[b] = arrive[1].valid && (arrive_bank[1] == BEAT_W'(b));
    if (b == 0) begin : g_first
      assign bank_read[b] = read_fire;
      assign address = bank_write_a[b] ? arrive_addr[0] : bank_write_b[b] ? arrive_addr[1] : read_head;
    end else begin : g_later
      assign bank_read[b] = read_stage[b];
      assign address = bank_write_a[b] ? arrive_addr[0] : bank_write_b[b] ? arrive_addr[1] : read_addr;
    end
    assign enable = bank_write_a[b] || bank_write_b[b] || bank_read[b];

    mcq_ram_1p #(
        .WIDTH(BEAT_CODE_W),
        .DEPTH(OQ_CELLS)
    ) u_bank (
        .clk  (clk),
        .en   (enable),
        .we   (bank_write_a[b] || bank_write_b[b]),
        .addr (address),
        .wdata(bank_write_a[b] ? arrive_code[0] : arrive_code[1]),
        .rdata(bank_rdata[b])
    );
  end

  // Decode, hold and present
  mcq_output_queue_readout u_readout (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_rdata     (bank_rdata),
      .decode_valid   (read_stage),
      .cell_class     (read_cell_class),
      .decode_addr    (decode_addr),
      .beat_valid     (egress.beat_valid),
      .beat_sop       (egress.beat_sop),
      .beat_eop       (egress.beat_eop),
      .beat_data      (egress.beat_data),
      .beat_class     (egress.beat_class),
      .cell_poison    (egress.cell_poison),
      .ecc_corrected  (ecc_corrected),
      .ecc_uncorrected(ecc_uncorrected),
      .ecc_where      (ecc_where)
  );

  // Reservations. A cell counts from its issue until its last bank is read,
  // or until it is dropped for poison.
  assign reserve = issue.valid && issue.by_output[port_id].valid;
  assign reserve_class = issue.by_output[port_id].tclass;
  assign release_cell = drop || read_done;
  assign release_class = drop ? complete_class : read_cell_class;

  always_comb begin
    total_next = total;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      count_next[c] = count[c];
      if (reserve && (reserve_class == class_t'(c))) begin
        count_next[c] = count_next[c] + 1'b1;
      end
      if (release_cell && (release_class == class_t'(c))) begin
        count_next[c] = count_next[c] - 1'b1;
      end
    end
    if (reserve && !release_cell) begin
      total_next = total + 1'b1;
    end else if (release_cell && !reserve) begin
      total_next = total - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_start) begin
      count <= '0;
      total <= '0;
    end else begin
      count <= count_next;
      total <= total_next;
    end
  end

  // Back-pressure
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      threshold[c] = (cfg.cls[c].oq_limit > HEADROOM) ? cfg.cls[c].oq_limit - HEADROOM : '0;
    end
  end

  // Every class is back-pressured while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bp.bp <= '1;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bp.bp[c] <= (count_next[c] >= threshold[c]) || (total_next >= TOTAL_LIMIT);
      end
    end
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_drop  <= 1'b0;
      poison_class <= '0;
    end else begin
      poison_drop <= drop;
      if (drop) begin
        poison_class <= complete_class;
      end
    end
  end

  // Flush. The disable sequence raises the request only after every matching
  // for this port has landed, and the egress starts no read while the port is
  // down, so the queue is still and every stored cell is linked. The request
  // is registered twice here, so the clears fan out from local flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_request      <= 1'b0;
      flush_request_seen <= 1'b0;
    end else begin
      flush_request      <= flush.request[port_id];
      flush_request_seen <= flush_request;
    end
  end

  assign flush_start = flush_request && !flush_request_seen;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_flush
    logic emit;

    assign emit = (flush_left[c] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush_left[c] <= '0;
        flush_drop[c] <= 1'b0;
      end else begin
        flush_left[c] <= flush_left[c] - count_t'(emit) + (flush_start ? linked[c] : '0);
        flush_drop[c] <= emit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_done <= 1'b0;
    end else begin
      flush_done <= flush_request && flush_request_seen && (flush_left == '0);
    end
  end

  assign flush.oq_done = flush_done;

  assign events.oq.poison_drop = poison_drop;
  assign events.oq.poison_class = poison_class;
  assign events.oq.ecc_corrected = ecc_corrected;
  assign events.oq.ecc_uncorrected = ecc_uncorrected;
  assign events.oq.ecc_where = ecc_where;
  assign events.oq.flush_drop = flush_drop;

endmodule
