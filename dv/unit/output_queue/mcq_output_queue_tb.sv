// Unit testbench for mcq_output_queue
module mcq_output_queue_tb;
  import mcq_pkg::*;

  // A matching issued at t saw back-pressure sampled at t - ISSUE_LAG: two
  // cycles of mask and snapshot registers plus the 16-cycle engine.
  localparam int unsigned ISSUE_LAG = 18;
  localparam int unsigned HISTORY = 32;
  localparam int unsigned TOTAL_LIMIT = OQ_CELLS - OQ_HEADROOM;
  localparam int unsigned READ_DONE_BOUND = 9;

  typedef struct packed {
    int unsigned                  id;
    class_t                       tclass;
    logic [BEATS-1:0]             poison;
    logic [BEATS-1:0][DATA_W-1:0] data;
    longint unsigned              issue_cycle;
  } cell_t;

  typedef struct packed {
    int unsigned     id;
    class_t          tclass;
    longint unsigned accept_cycle;
    logic [1:0]      error_kind;
  } read_t;

  localparam logic [1:0] ERROR_NONE = 2'd0;
  localparam logic [1:0] ERROR_SINGLE = 2'd1;
  localparam logic [1:0] ERROR_DOUBLE = 2'd2;

  logic   clk;
  logic   rst_n;
  phase_t phase;
  port_t  port_id;

  mcq_cfg_if cfg ();
  mcq_issue_if issue ();
  mcq_beat_if xbar ();
  mcq_bp_if bp_link ();
  mcq_oq_egress_if egress ();
  mcq_event_if events ();
  mcq_flush_if flush ();

  mcq_output_queue dut (
      .clk    (clk),
      .port_id(port_id),
      .rst_n  (rst_n),
      .phase  (phase),
      .cfg    (cfg.unit),
      .issue  (issue.sink),
      .xbar   (xbar.dst),
      .bp     (bp_link.oq),
      .egress (egress.oq),
      .flush  (flush.oq),
      .events (events.oq_unit)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Random source
  longint unsigned rng_state;

  function automatic logic [31:0] rand32();
    return 32'(mcq_unit_random_pkg::next_random(rng_state) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  function automatic class_t pick_class(class_mask_t mask);
    int unsigned pick;
    pick = below($countones(mask));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (mask[c]) begin
        if (pick == 0) begin
          return class_t'(c);
        end
        pick--;
      end
    end
    return '0;
  endfunction

  // Run state
  string test_name;
  string seed_name;
  longint unsigned cycle;
  longint unsigned run_cycles;
  longint unsigned watchdog;
  longint unsigned reset_at;
  bit traffic_on;
  int unsigned issue_permille;
  int unsigned read_permille;
  int unsigned poison_permille;
  int unsigned single_permille;
  int unsigned double_permille;
  bit failed;
  bit first_after_reset;
  longint unsigned cycles_out_of_reset;

  // Reference model
  cell_t flight[2][$];
  cell_t store[int unsigned];
  int unsigned expected[NUM_CLASSES][$];
  read_t reads[$];
  longint unsigned issued[NUM_CLASSES];
  longint unsigned dropped[NUM_CLASSES];
  longint unsigned linked[NUM_CLASSES];
  longint unsigned taken[NUM_CLASSES];
  longint unsigned taken_ring[HISTORY][NUM_CLASSES];
  class_mask_t bp_history[HISTORY];
  int unsigned next_id;
  bit drop_pending;
  class_t drop_pending_class;
  longint unsigned poison_events[NUM_CLASSES];
  longint unsigned corrected_events;
  longint unsigned uncorrected_events;
  longint unsigned singles_injected;
  longint unsigned injections;
  longint unsigned doubles_injected;
  longint unsigned cells_out;
  longint unsigned poisoned_out;
  longint unsigned bp_cycles;
  int unsigned max_total;
  int read_latency;

  // Flush state
  bit hold_issue;
  bit hold_reads;
  longint unsigned last_read_cycle;
  longint unsigned flushed[NUM_CLASSES];
  longint unsigned flush_events[NUM_CLASSES];
  int unsigned flushes;
  int unsigned flushed_cells;
  int unsigned max_total_after_flush;
  bit late_fill_done;
  bit flushing;

  // Driver to monitor hand-over
  bit issue_cell_valid;
  cell_t issue_cell;
  logic [1:0] read_error_kind;
  ecc_where_t read_where;
  ecc_where_t where_expected[$];
  longint unsigned wheres_checked;

  // Beat being checked on the egress side
  read_t out_read;
  int unsigned out_beat;

  task automatic fail(string reason);
    if (!failed) begin
      $display("FAIL %s: cycle %0d: %s", test_name, cycle, reason);
    end
    failed = 1'b1;
    $fatal(1, "FAIL %s", test_name);
  endtask

  function automatic int unsigned history_index(int unsigned back);
    return 32'((cycle + HISTORY - 64'(back)) % HISTORY);
  endfunction

  function automatic int unsigned threshold(class_t c);
    int unsigned limit;
    limit = 32'(cfg.cls[c].oq_limit);
    return (limit > OQ_HEADROOM) ? limit - OQ_HEADROOM : 0;
  endfunction

  function automatic void clear_model();
    for (int p = 0; p < 2; p++) begin
      flight[p].delete();
    end
    store.delete();
    reads.delete();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expected[c].delete();
      issued[c]  = 0;
      dropped[c] = 0;
      flushed[c] = 0;
      flush_events[c] = 0;
      linked[c]  = 0;
      taken[c]   = 0;
      for (int h = 0; h < HISTORY; h++) begin
        taken_ring[h][c] = 0;
      end
    end
    for (int h = 0; h < HISTORY; h++) begin
      bp_history[h] = '1;
    end
    drop_pending = 1'b0;
    out_beat = 0;
    where_expected.delete();
    first_after_reset = 1'b1;
    cycles_out_of_reset = 0;
    // Reads cut off by a reset never report their injected errors
    singles_injected = corrected_events;
    doubles_injected = uncorrected_events;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      poison_events[c] = 0;
    end
  endfunction

  // Bit flips straight into a bank, between the write and the read of a cell
  task automatic flip_stored(int unsigned bank, oq_addr_t address, logic [BEAT_CODE_W-1:0] mask);
    case (bank)
      0: dut.g_bank[0].u_bank.g_model.memory[address] ^= mask;
      1: dut.g_bank[1].u_bank.g_model.memory[address] ^= mask;
      2: dut.g_bank[2].u_bank.g_model.memory[address] ^= mask;
      default: dut.g_bank[3].u_bank.g_model.memory[address] ^= mask;
    endcase
  endtask

  function automatic logic [BEAT_CODE_W-1:0] error_mask(logic [1:0] kind);
    logic [BEAT_CODE_W-1:0] mask;
    int unsigned lane;
    int unsigned first;
    int unsigned second;
    mask = '0;
    lane = below(LANES);
    first = below(LANE_CODE_W);
    mask[lane*LANE_CODE_W+first] = 1'b1;
    if (kind == ERROR_DOUBLE) begin
      second = (first + 1 + below(LANE_CODE_W - 1)) % LANE_CODE_W;
      mask[lane*LANE_CODE_W+second] = 1'b1;
    end else if (chance(300)) begin
      // A second single error in another lane of the same beat
      lane = (lane + 1 + below(LANES - 1)) % LANES;
      mask[lane*LANE_CODE_W+below(LANE_CODE_W)] = 1'b1;
    end
    return mask;
  endfunction

  // Hamming position of code bit i of a lane: data bits at the positions that
  // are not powers of two, check bit k at 2**k, overall parity at zero
  function automatic int unsigned code_position(int unsigned i);
    if (i < LANE_W) return mcq_secded_pkg::data_position(i);
    if (i < LANE_CODE_W - 1) return 1 << (i - LANE_W);
    return 0;
  endfunction

  // Error log location of a read with these flips: the lowest flipped lane,
  // its parity above the XOR of the flipped positions
  function automatic ecc_where_t expected_where(int unsigned bank, oq_addr_t address,
                                                logic [BEAT_CODE_W-1:0] mask);
    ecc_where_t where;
    int unsigned lane;
    int unsigned syndrome;
    bit parity;
    lane = 0;
    while (mask[lane*LANE_CODE_W+:LANE_CODE_W] == '0) lane++;
    syndrome = 0;
    parity = 1'b0;
    for (int i = 0; i < LANE_CODE_W; i++) begin
      if (mask[lane*LANE_CODE_W+i]) begin
        syndrome ^= code_position(i);
        parity = !parity;
      end
    end
    where.address = ECC_ADDR_W'(address);
    where.beat = BEAT_W'(bank);
    where.lane = ECC_LANE_W'(lane);
    where.syndrome = {parity, 7'(syndrome)};
    return where;
  endfunction

  // Driver: inputs of the current cycle, set on the falling edge
  task automatic drive_cycle();
    class_mask_t allowed;
    class_mask_t lagged_bp;
    class_t chosen;
    int unsigned candidates;
    issue_out_t [NUM_PORTS-1:0] by_output;
    xbar_beat_t [1:0] beats;

    issue_cell_valid = 1'b0;
    read_error_kind = ERROR_NONE;
    by_output = '0;
    beats = '0;

    // Issue on plane A at phase 2 and plane B at phase 0
    issue.valid <= 1'b0;
    issue.plane <= 1'b0;
    if (rst_n && traffic_on && !hold_issue && ((phase == ISSUE_PHASE_A) || (phase == ISSUE_PHASE_B))) begin
      lagged_bp = bp_history[history_index(ISSUE_LAG)];
      allowed   = ~lagged_bp;
      // One cell in the first cycle after reset, to a class with room
      if (first_after_reset) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          allowed[c] = (threshold(class_t'(c)) != 0);
        end
      end
      candidates = $countones(allowed);
      for (int j = 0; j < NUM_PORTS; j++) begin
        by_output[j].valid = chance(500);
        by_output[j].src = port_t'(below(NUM_PORTS));
        by_output[j].tclass = class_t'(below(NUM_CLASSES));
        by_output[j].mcast = chance(100);
      end
      by_output[port_id].valid = 1'b0;
      if ((candidates != 0) && (chance(issue_permille) || first_after_reset)) begin
        chosen = pick_class(allowed);
        issue_cell.id = next_id;
        issue_cell.tclass = chosen;
        issue_cell.poison = '0;
        if (chance(poison_permille)) begin
          issue_cell.poison[below(BEATS)] = 1'b1;
        end
        for (int b = 0; b < BEATS; b++) begin
          for (int w = 0; w < DATA_W / 32; w++) begin
            issue_cell.data[b][w*32+:32] = rand32();
          end
        end
        issue_cell.issue_cycle = cycle;
        issue_cell_valid = 1'b1;
        by_output[port_id].valid = 1'b1;
        by_output[port_id].tclass = chosen;
      end
      issue.valid <= (by_output != '0) || chance(200);
      issue.plane <= (phase == ISSUE_PHASE_B);
    end
    issue.by_output <= by_output;
    issue.by_input  <= '0;
    if (rst_n) begin
      first_after_reset = 1'b0;
    end

    // Crossbar beats of cells in flight
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < DATA_W / 32; w++) begin
        beats[p].data[w*32+:32] = rand32();
      end
      beats[p].tclass = class_t'(below(NUM_CLASSES));
      if (flight[p].size() != 0) begin
        longint unsigned age;
        age = cycle - flight[p][0].issue_cycle;
        if ((age >= 64'(ISSUE_TO_OQ)) && (age < 64'(ISSUE_TO_OQ + BEATS))) begin
          int unsigned b;
          b = 32'(age - ISSUE_TO_OQ);
          beats[p].valid = 1'b1;
          beats[p].sop = (b == 0);
          beats[p].eop = (b == BEATS - 1);
          beats[p].tclass = flight[p][0].tclass;
          beats[p].poison = flight[p][0].poison[b];
          beats[p].data = flight[p][0].data[b];
        end
      end
    end
    xbar.beat <= beats;

    // Egress role: a random class among those available, with random stalls
    egress.read_valid <= 1'b0;
    egress.read_class <= class_t'(below(NUM_CLASSES));
    if (rst_n && !hold_reads && (egress.cell_avail != '0) && chance(read_permille)) begin
      chosen = pick_class(egress.cell_avail);
      egress.read_valid <= 1'b1;
      egress.read_class <= chosen;
      if (egress.read_ready) begin
        if (chance(double_permille)) begin
          read_error_kind = ERROR_DOUBLE;
        end else if (chance(single_permille)) begin
          read_error_kind = ERROR_SINGLE;
        end
        if (read_error_kind != ERROR_NONE) begin
          int unsigned bank;
          logic [BEAT_CODE_W-1:0] mask;
          bank = below(BEATS);
          mask = error_mask(read_error_kind);
          flip_stored(bank, dut.head[chosen], mask);
          read_where = expected_where(bank, dut.head[chosen], mask);
        end
      end
    end
  endtask

  // Monitor: everything seen in the cycle that ends on this edge
  task automatic monitor_cycle();
    int unsigned total_low;
    int unsigned total_high;
    int unsigned class_low;
    int unsigned class_high;
    longint unsigned old_ring;
    xbar_beat_t beat;

    if (!failed && !rst_n) begin
      clear_model();
    end else if (!failed) begin
      // Complete cells: linked the cycle after their last beat, and a read
      // lowers the mask by the next cycle
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!flushing && (egress.cell_avail[c] != (linked[c] > taken[c]))) begin
          fail($sformatf(
               "cell_avail[%0d] is %0b with %0d linked and %0d read",
               c,
               egress.cell_avail[c],
               linked[c],
               taken[c]
               ));
        end
      end

      // Back-pressure from the counts up to the last cycle. A read releases
      // its cell somewhere between the accept and the last beat out.
      total_low  = 0;
      total_high = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        old_ring   = taken_ring[history_index(READ_DONE_BOUND)][c];
        class_low  = 32'(issued[c] - dropped[c] - flushed[c] - taken[c]);
        class_high = 32'(issued[c] - dropped[c] - flushed[c] - old_ring);
        total_low += class_low;
        total_high += class_high;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        old_ring   = taken_ring[history_index(READ_DONE_BOUND)][c];
        class_low  = 32'(issued[c] - dropped[c] - flushed[c] - taken[c]);
        class_high = 32'(issued[c] - dropped[c] - flushed[c] - old_ring);
        if ((class_low >= threshold(class_t'(c))) || (total_low >= TOTAL_LIMIT)) begin
          if (!flushing && !bp_link.bp[c]) begin
            fail($sformatf(
                 "bp[%0d] low with at least %0d cells (limit %0d), %0d in total",
                 c,
                 class_low,
                 cfg.cls[c].oq_limit,
                 total_low
                 ));
          end
        end
        // The reset value holds every class back for the first cycle
        if ((class_high < threshold(
                class_t'(c)
            )) && (total_high < TOTAL_LIMIT) && (cycles_out_of_reset != 0)) begin
          if (!flushing && bp_link.bp[c]) begin
            fail($sformatf(
                 "bp[%0d] high with at most %0d cells (limit %0d), %0d in total",
                 c,
                 class_high,
                 cfg.cls[c].oq_limit,
                 total_high
                 ));
          end
        end
        if ((32'(cfg.cls[c].oq_limit) > OQ_HEADROOM) && (class_low > 32'(cfg.cls[c].oq_limit))) begin
          fail($sformatf(
               "class %0d holds %0d cells over its limit %0d", c, class_low, cfg.cls[c].oq_limit));
        end
      end
      if (total_low > OQ_CELLS) begin
        fail($sformatf("output queue overflow: %0d cells", total_low));
      end
      if (total_low > max_total) begin
        max_total = total_low;
      end
      if (total_low > max_total_after_flush) begin
        max_total_after_flush = total_low;
      end

      // Flush drops, one per class per cycle at most
      for (int c = 0; c < NUM_CLASSES; c++) begin
        flush_events[c] += events.oq.flush_drop[c];
      end
      if (bp_link.bp != '0) begin
        bp_cycles++;
      end
      bp_history[history_index(0)] = bp_link.bp;

      // Poison drop event, one cycle after the last beat
      if (events.oq.poison_drop != drop_pending) begin
        fail("poison_drop event missing or unexpected");
      end
      if (drop_pending && (events.oq.poison_class != drop_pending_class)) begin
        fail("poison_class wrong");
      end
      if (events.oq.poison_drop) begin
        poison_events[events.oq.poison_class]++;
      end
      drop_pending = 1'b0;

      // Issue
      if (issue.valid && issue.by_output[port_id].valid) begin
        if (!issue_cell_valid) begin
          fail("issue without a bench cell");
        end
        flight[issue.plane].push_back(issue_cell);
        store[issue_cell.id] = issue_cell;
        issued[issue_cell.tclass]++;
        next_id++;
      end

      // Arrivals
      for (int p = 0; p < 2; p++) begin
        beat = xbar.beat[p];
        if (beat.valid && beat.eop) begin
          cell_t entry;
          entry = flight[p].pop_front();
          if (entry.poison != '0) begin
            dropped[entry.tclass]++;
            drop_pending = 1'b1;
            drop_pending_class = entry.tclass;
            store.delete(entry.id);
          end else begin
            linked[entry.tclass]++;
            expected[entry.tclass].push_back(entry.id);
          end
        end
      end

      // Read accept
      if (egress.read_valid && egress.read_ready) begin
        read_t  read;
        class_t c;
        c = egress.read_class;
        if (expected[c].size() == 0) begin
          fail($sformatf("read of class %0d with no complete cell", c));
        end
        read.id = expected[c].pop_front();
        read.tclass = c;
        read.accept_cycle = cycle;
        read.error_kind = read_error_kind;
        if (read_error_kind != ERROR_NONE) begin
          injections++;
          where_expected.push_back(read_where);
        end
        if (read_error_kind == ERROR_SINGLE) begin
          singles_injected++;
        end else if (read_error_kind == ERROR_DOUBLE) begin
          doubles_injected++;
        end
        reads.push_back(read);
        taken[c]++;
        last_read_cycle = cycle;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        taken_ring[history_index(0)][c] = taken[c];
      end

      // Beats out
      if (egress.beat_valid) begin
        cell_t entry;
        if (egress.beat_sop) begin
          if (out_beat != 0) begin
            fail("first beat inside a cell");
          end
          if (reads.size() == 0) begin
            fail("beats without a read");
          end
          out_read = reads.pop_front();
          if (read_latency < 0) begin
            read_latency = int'(cycle - out_read.accept_cycle);
          end else if (read_latency != int'(cycle - out_read.accept_cycle)) begin
            fail($sformatf(
                 "read latency %0d, earlier %0d", cycle - out_read.accept_cycle, read_latency));
          end
          if (egress.beat_class != out_read.tclass) begin
            fail("beat_class differs from the read class");
          end
          if (egress.cell_poison != (out_read.error_kind == ERROR_DOUBLE)) begin
            fail($sformatf(
                 "cell_poison %0b after error kind %0d", egress.cell_poison, out_read.error_kind));
          end
          cells_out++;
          if (egress.cell_poison) begin
            poisoned_out++;
          end
        end else if (out_beat == 0) begin
          fail("beat outside a cell");
        end
        entry = store[out_read.id];
        if ((out_read.error_kind != ERROR_DOUBLE) && (egress.beat_data != entry.data[out_beat])) begin
          fail($sformatf(
               "data of cell %0d class %0d beat %0d differs", out_read.id, out_read.tclass, out_beat
               ));
        end
        if (egress.beat_eop != (out_beat == BEATS - 1)) begin
          fail("beat_eop misplaced");
        end
        out_beat = (out_beat + 1) % BEATS;
        if (out_beat == 0) begin
          store.delete(out_read.id);
        end
      end else if (out_beat != 0) begin
        fail("gap inside a cell on the egress side");
      end

      cycles_out_of_reset++;
      // Error location of every erroneous read, in read order
      if (events.oq.ecc_corrected || events.oq.ecc_uncorrected) begin
        if (where_expected.size() == 0) begin
          fail("error event without an injected error");
        end else begin
          ecc_where_t expected_location;
          expected_location = where_expected.pop_front();
          if (events.oq.ecc_where != expected_location) begin
            fail($sformatf("error location %p, expected %p", events.oq.ecc_where,
                           expected_location));
          end
          wheres_checked++;
        end
      end else if (events.oq.ecc_where != '0) begin
        fail("error location without an error event");
      end
      if (events.oq.ecc_corrected) begin
        corrected_events++;
      end
      if (events.oq.ecc_uncorrected) begin
        uncorrected_events++;
      end
    end
    cycle++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      drive_cycle();
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      monitor_cycle();
    end
  end

  // Slot phase, as the slot timer keeps it
  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  function automatic bit model_empty();
    for (int p = 0; p < 2; p++) begin
      if (flight[p].size() != 0) begin
        return 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (expected[c].size() != 0) begin
        return 1'b0;
      end
    end
    return (reads.size() == 0) && (out_beat == 0);
  endfunction

  // Port flush as the disable sequence runs it: issues and reads stop, the
  // request comes as soon as the last cell has landed and the last read has
  // released its cell, and the queue must report every stored cell per class
  // before its done.
  task automatic flush_queue();
    longint unsigned expected_drops[NUM_CLASSES];
    longint unsigned events_before[NUM_CLASSES];
    longint unsigned start;
    int unsigned stored;
    hold_issue = 1'b1;
    hold_reads = 1'b1;
    while ((flight[0].size() != 0) || (flight[1].size() != 0) ||
           (cycle < last_read_cycle + READ_DONE_BOUND)) begin
      @(posedge clk);
    end
    @(negedge clk);
    stored = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expected_drops[c] = 64'(expected[c].size());
      events_before[c] = flush_events[c];
      stored += expected[c].size();
    end
    flush.request <= port_mask_t'(rand32()) | (port_mask_t'(1) << port_id);
    start = cycle;

    // The model forgets the stored cells, and the queue follows within a
    // few cycles
    flushing = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      foreach (expected[c][i]) begin
        store.delete(expected[c][i]);
      end
      expected[c].delete();
      flushed[c] += expected_drops[c];
      linked[c] = taken[c];
    end
    while (!flush.oq_done) begin
      @(posedge clk);
      #0;
      if (cycle > start + OQ_CELLS + 16) begin
        fail("flush done not seen");
      end
    end
    if (egress.cell_avail != '0) begin
      fail("cells available after the flush");
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (flush_events[c] - events_before[c] != expected_drops[c]) begin
        fail($sformatf("class %0d: %0d flush drops for %0d stored cells", c,
                       flush_events[c] - events_before[c], expected_drops[c]));
      end
    end

    // Request and done fall in turn, and the drops stop
    repeat (below(4)) @(posedge clk);
    @(negedge clk);
    flush.request <= port_mask_t'(rand32()) & ~(port_mask_t'(1) << port_id);
    repeat (3) @(posedge clk);
    #0;
    if (flush.oq_done) begin
      fail("flush done still high after the request fell");
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (flush_events[c] - events_before[c] != expected_drops[c]) begin
        fail($sformatf("class %0d: flush drops after the done", c));
      end
    end

    flushing = 1'b0;
    flushes++;
    flushed_cells += stored;
    max_total_after_flush = 0;
    @(negedge clk);
    hold_issue = 1'b0;
    hold_reads = 1'b0;
  endtask

  task automatic configure();
    cfg.glb <= '0;
    cfg.glb.class_enable <= '1;
    cfg.port <= '0;
    cfg.port_up <= '1;
    flush.request <= '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg_t  cls;
      int unsigned kind;
      cls  = '0;
      kind = below(8);
      if (kind == 0) begin
        cls.oq_limit = OQ_COUNT_W'(below(OQ_HEADROOM + 1));
      end else if (kind == 1) begin
        cls.oq_limit = OQ_COUNT_W'(OQ_CELLS);
      end else begin
        cls.oq_limit = OQ_COUNT_W'(OQ_HEADROOM + 1 + below(OQ_CELLS - OQ_HEADROOM));
      end
      cfg.cls[c] <= cls;
      $display("  class %0d oq_limit %0d", c, cls.oq_limit);
    end
  endtask

  // Traffic modes, changed every few thousand cycles
  task automatic pick_mode();
    int unsigned mode;
    mode = below(4);
    case (mode)
      0: begin
        issue_permille = 950;
        read_permille  = 1000;
      end
      1: begin
        issue_permille = 950;
        read_permille  = 50;
      end
      2: begin
        issue_permille = 150;
        read_permille  = 900;
      end
      default: begin
        issue_permille = 500 + below(500);
        read_permille  = 200 + below(800);
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "output_queue";
    end
    if (!$value$plusargs("seed=%s", seed_name)) begin
      seed_name = "output_queue_default";
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 100000;
    end
    watchdog = run_cycles + 20000;
    rng_state = mcq_unit_random_pkg::seed_from_name(seed_name);
    failed = 1'b0;
    cycle = 0;
    next_id = 0;
    read_latency = -1;
    max_total = 0;
    bp_cycles = 0;
    corrected_events = 0;
    uncorrected_events = 0;
    injections = 0;
    cells_out = 0;
    poisoned_out = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      poison_events[c] = 0;
    end
    poison_permille = 20;
    wheres_checked = 0;
    hold_issue = 1'b0;
    hold_reads = 1'b0;
    last_read_cycle = 0;
    flushes = 0;
    flushed_cells = 0;
    max_total_after_flush = 0;
    late_fill_done = 1'b0;
    flushing = 1'b0;
    single_permille = 20;
    double_permille = 10;
    traffic_on = 1'b0;
    port_id = port_t'(below(NUM_PORTS));
    $display("%s: seed %s, %0d ports, port %0d", test_name, seed_name, NUM_PORTS, port_id);
    configure();
    pick_mode();
    clear_model();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic_on = 1'b1;

    // Mid-traffic reset, then traffic again from the first cycle after it
    reset_at   = run_cycles / 2;
    while (cycle < run_cycles) begin
      @(posedge clk);
      if ((cycle % 3000) == 0) begin
        pick_mode();
      end
      // Flushes at random points, and one after a fill late in the run
      if ((test_name == "output_queue_flush" || test_name == "output_queue_flush_p4") &&
          (cycle + 6000 < run_cycles) && ((cycle % 2000) == 1000 + 64'(below(8)))) begin
        flush_queue();
      end
      if ((test_name == "output_queue_flush" || test_name == "output_queue_flush_p4") &&
          !late_fill_done && (cycle >= run_cycles - 5000)) begin
        late_fill_done = 1'b1;
        issue_permille = 950;
        read_permille  = 50;
        repeat (2000) @(posedge clk);
        flush_queue();
        issue_permille = 950;
        read_permille  = 30;
      end
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        configure();
        rst_n <= 1'b1;
      end
    end

    // Drain
    traffic_on = 1'b0;
    read_permille = 1000;
    while (!model_empty() || (egress.cell_avail != '0)) begin
      @(posedge clk);
      if (cycle > watchdog) begin
        fail("watchdog: the queue did not drain");
      end
    end
    repeat (20) @(posedge clk);

    // End checks
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (egress.cell_avail[c]) begin
        fail("cell_avail set after the drain");
      end
      if (bp_link.bp[c] != (threshold(class_t'(c)) == 0)) begin
        fail($sformatf("bp[%0d] is %0b on an empty queue", c, bp_link.bp[c]));
      end
    end
    if (store.size() != 0) begin
      fail($sformatf("%0d cells never came out", store.size()));
    end
    if (corrected_events < singles_injected) begin
      fail($sformatf(
           "%0d corrected events for %0d single-error reads", corrected_events, singles_injected));
    end
    if (uncorrected_events < doubles_injected) begin
      fail($sformatf(
           "%0d uncorrected events for %0d double-error reads", uncorrected_events, doubles_injected
           ));
    end
    if (corrected_events > singles_injected) begin
      fail("corrected events without an injected error");
    end
    if (uncorrected_events > doubles_injected) begin
      fail("uncorrected events without an injected error");
    end
    if ((injections == 0) || (poisoned_out == 0) || (wheres_checked == 0)) begin
      fail("run too short to inject errors");
    end
    $display("  %0d error locations checked", wheres_checked);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (poison_events[c] != dropped[c]) begin
        fail($sformatf(
             "class %0d: %0d poison events for %0d poisoned cells", c, poison_events[c], dropped[c]
             ));
      end
    end
    if (max_total < TOTAL_LIMIT) begin
      fail($sformatf("the queue never filled (peak %0d)", max_total));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (flush_events[c] != flushed[c]) begin
        fail($sformatf("class %0d: %0d flush drops for %0d flushed cells", c, flush_events[c],
                       flushed[c]));
      end
    end
    if (test_name == "output_queue_flush" || test_name == "output_queue_flush_p4") begin
      if (flushes < 3 || flushed_cells == 0) begin
        fail("flush stimulus too weak");
      end
      if (max_total_after_flush < TOTAL_LIMIT) begin
        fail($sformatf("the queue did not fill after the last flush (peak %0d)",
                       max_total_after_flush));
      end
      $display("  %0d flushes discarded %0d cells", flushes, flushed_cells);
    end
    $display("  cells out %0d, %0d reads with injected bit errors, %0d of them poisoned",
             cells_out, injections, poisoned_out);
    $display("  peak occupancy %0d of %0d, back-pressure in %0d of %0d cycles", max_total,
             OQ_CELLS, bp_cycles, cycle);
    $display("  read latency %0d cycles (read accept to first beat)", read_latency);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
