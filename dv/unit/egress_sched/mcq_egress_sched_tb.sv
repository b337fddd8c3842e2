// Unit testbench for mcq_egress_sched
module mcq_egress_sched_tb;
  import mcq_pkg::*;

  // Output queue model: read accepted at d, beats from d + READ_TO_BEAT,
  // reads on even phases only, one in progress at a time. A looser mode takes
  // reads in any cycle, so that the scheduler does not lean on that rule.
  localparam longint unsigned READ_TO_BEAT = 5;
  localparam longint unsigned CELL_ONE = 65536;
  localparam longint unsigned PACER_CAP = 2 * CELL_ONE;
  localparam longint unsigned CELL_BEATS = BEATS;

  typedef struct packed {
    int unsigned id;
    class_t      tclass;
    logic        poison;
  } cell_t;

  typedef struct packed {
    cell_t           entry;
    longint unsigned beat_cycle;
  } read_t;

  typedef struct packed {
    class_t          tclass;
    longint unsigned due;
  } credit_return_t;

  logic   clk;
  logic   rst_n;
  phase_t phase;
  port_t  port_id;

  mcq_cfg_if cfg ();
  mcq_oq_egress_if oq ();
  mcq_event_if events ();

  logic tx_valid;
  logic tx_sop;
  logic tx_eop;
  logic [CLASS_W-1:0] tx_vc;
  logic [DATA_W-1:0] tx_data;
  logic tx_credit_valid;
  logic [CLASS_W-1:0] tx_credit_vc;

  mcq_egress_sched dut (
      .clk            (clk),
      .port_id        (port_id),
      .rst_n          (rst_n),
      .phase          (phase),
      .cfg            (cfg.unit),
      .oq             (oq.egress),
      .tx_valid       (tx_valid),
      .tx_sop         (tx_sop),
      .tx_eop         (tx_eop),
      .tx_vc          (tx_vc),
      .tx_data        (tx_data),
      .tx_credit_valid(tx_credit_valid),
      .tx_credit_vc   (tx_credit_vc),
      .events         (events.egress_unit)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Random source
  // Advanced through a ref argument, which lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  longint unsigned rng_state;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] rand32();
    return 32'(mcq_unit_random_pkg::next_random(rng_state) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  // Run control
  string test_name;
  string seed_name;
  longint unsigned cycle;
  longint unsigned watchdog;
  bit failed;
  bit port_up;
  bit port_up_ahead;

  // Traffic knobs
  int unsigned arrival_permille[NUM_CLASSES];
  int unsigned backlog_floor[NUM_CLASSES];
  int unsigned poison_permille;
  int unsigned stall_permille;
  int unsigned return_delay_min;
  int unsigned return_delay_span;
  bit hold_returns;
  bit free_ready;
  bit inject_extra_return;
  class_t extra_return_class;
  int unsigned junk_return_permille;

  // Output queue model
  cell_t queue[NUM_CLASSES][$];
  read_t reads[$];
  longint unsigned last_read_cycle;
  bit read_ready_now;
  int unsigned next_id;

  // Downstream model
  credit_return_t returns[$];
  int unsigned outstanding[NUM_CLASSES];
  cell_t tx_expect[$];
  bit first_pending;
  cell_t first_entry;
  cell_t tx_current;
  int unsigned tx_beat;

  // Egress reference state
  longint unsigned model_credit[NUM_CLASSES];
  longint unsigned model_loaded[NUM_CLASSES];
  longint unsigned pacer;
  bit port_up_before;
  class_mask_t eligible_before;
  class_mask_t servable_before;
  bit started_before;
  bit expect_poison_event;
  bit expect_tx_event;
  class_t expect_tx_class;
  bit expect_credit_err;
  bit expect_flush_event;
  class_t expect_flush_class;
  bit return_now;
  class_t return_class_now;
  global_cfg_t glb_seen;
  class_cfg_t [NUM_CLASSES-1:0] cls_seen;
  int unsigned config_settle;

  // Measurements
  longint unsigned starts[NUM_CLASSES];
  longint unsigned sent[NUM_CLASSES];
  longint unsigned credit_errors_seen;
  longint unsigned poison_drops_seen;
  longint unsigned flush_drops_seen;
  longint unsigned pin_cuts_seen;
  longint unsigned avail_rise_cycle;
  bit latency_probe;
  bit probe_pending;
  int latency_min;
  int latency_max;

  task automatic fail(string reason);
    if (!failed) begin
      $display("FAIL %s: cycle %0d: %s", test_name, cycle, reason);
    end
    failed = 1'b1;
    $fatal(1, "FAIL %s", test_name);
  endtask

  function automatic logic [DATA_W-1:0] beat_pattern(int unsigned id, int unsigned beat);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[w*32+:32] = (id * 32'h9e37_79b9) ^ (beat << 28) ^ (w * 32'h0101_0101);
    end
    return data;
  endfunction

  function automatic int unsigned level_key(class_t c);
    return (32'(cfg.cls[c].level) << CLASS_W) | 32'(c);
  endfunction

  function automatic class_mask_t model_eligible();
    class_mask_t mask;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mask[c] = port_up && cfg.glb.class_enable[c] && oq.cell_avail[c] && (model_credit[c] != 0);
    end
    return mask;
  endfunction

  // Classes that can be chosen when eligible: a zero quantum gets no share
  function automatic class_mask_t servable();
    class_mask_t mask;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mask[c] = cfg.cls[c].strict || (cfg.cls[c].quantum != '0);
    end
    return mask;
  endfunction

  function automatic void clear_model();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queue[c].delete();
      outstanding[c]  = 0;
      model_credit[c] = 0;
      model_loaded[c] = 0;
    end
    reads.delete();
    returns.delete();
    tx_expect.delete();
    tx_beat = 0;
    pacer = 0;
    port_up_before = 1'b0;
    eligible_before = '0;
    servable_before = '0;
    started_before = 1'b0;
    expect_poison_event = 1'b0;
    expect_tx_event = 1'b0;
    expect_credit_err = 1'b0;
    expect_flush_event = 1'b0;
    first_pending = 1'b0;
    last_read_cycle = 0;
    config_settle = 4;
  endfunction

  function automatic void add_cell(class_t c);
    cell_t entry;
    entry.id = next_id;
    entry.tclass = c;
    entry.poison = chance(poison_permille);
    next_id++;
    queue[c].push_back(entry);
  endfunction

  // Driver: inputs of the current cycle, set on the falling edge
  task automatic drive_cycle();
    bit returned;

    // Output queue side: the mask shows cells stored up to the last cycle
    for (int c = 0; c < NUM_CLASSES; c++) begin
      oq.cell_avail[c] <= rst_n && (queue[c].size() != 0);
    end
    if (free_ready) begin
      read_ready_now = rst_n && (reads.size() < 2) && chance(700);
    end else begin
      read_ready_now = rst_n && !phase[0] && (cycle >= last_read_cycle + 4 || last_read_cycle == 0)
          && !chance(stall_permille);
    end
    oq.read_ready <= read_ready_now;

    oq.beat_valid <= 1'b0;
    oq.beat_sop <= 1'b0;
    oq.beat_eop <= 1'b0;
    oq.cell_poison <= 1'b0;
    oq.beat_class <= class_t'(below(NUM_CLASSES));
    oq.beat_data <= beat_pattern(rand32(), 7);
    if (reads.size() != 0) begin
      longint unsigned age;
      if ((cycle >= reads[0].beat_cycle) && (cycle < reads[0].beat_cycle + CELL_BEATS)) begin
        age = cycle - reads[0].beat_cycle;
        oq.beat_valid <= 1'b1;
        oq.beat_sop <= (age == 0);
        oq.beat_eop <= (age == CELL_BEATS - 1);
        oq.cell_poison <= (age == 0) && reads[0].entry.poison;
        oq.beat_class <= reads[0].entry.tclass;
        oq.beat_data <= beat_pattern(reads[0].entry.id, 32'(age));
      end
    end

    // Arrivals, visible from the next cycle
    if (rst_n && probe_pending) begin
      add_cell(class_t'(below(NUM_CLASSES)));
      avail_rise_cycle = cycle + 1;
      latency_probe = 1'b1;
      probe_pending = 1'b0;
    end
    if (rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (chance(arrival_permille[c]) || (queue[c].size() < backlog_floor[c])) begin
          add_cell(class_t'(c));
        end
      end
    end

    // Downstream credit returns, one per cycle at most
    returned   = 1'b0;
    return_now = 1'b0;
    if (rst_n && port_up && inject_extra_return) begin
      returned = 1'b1;
      return_class_now = extra_return_class;
      inject_extra_return = 1'b0;
    end else if (rst_n && port_up && !hold_returns && (returns.size() != 0)
                 && (returns[0].due <= cycle)) begin
      return_class_now = returns[0].tclass;
      returns.pop_front();
      returned = 1'b1;
      outstanding[return_class_now]--;
    end else if (!port_up && chance(junk_return_permille)) begin
      returned = 1'b1;
      return_class_now = class_t'(below(NUM_CLASSES));
    end
    return_now = returned;
    tx_credit_valid <= returned;
    tx_credit_vc <= returned ? return_class_now : class_t'(below(NUM_CLASSES));
  endtask

  // Monitor: everything seen in the cycle that ends on this edge
  task automatic monitor_cycle();
    class_mask_t eligible_now;
    bit start;
    bit refund;
    bit rise;
    class_t c;

    eligible_now = model_eligible();

    // Register writes take a few cycles to reach the unit, so the choice
    // checks rest for four cycles after any change
    if ((cfg.glb != glb_seen) || (cfg.cls != cls_seen)) begin
      config_settle = 4;
    end else if (config_settle != 0) begin
      config_settle--;
    end
    glb_seen = cfg.glb;
    cls_seen = cfg.cls;
    start = oq.read_valid && oq.read_ready;
    rise = port_up && !port_up_before;
    refund = oq.beat_valid && oq.beat_sop && oq.cell_poison && port_up;

    // Start checks against the state the choice was made from
    if (oq.read_valid && !port_up) begin
      fail("read_valid while the port is down");
    end
    if (start) begin
      c = oq.read_class;
      if (!eligible_now[c]) begin
        fail($sformatf(
             "start of class %0d that is not eligible (credit %0d, queue %0d)",
             c,
             model_credit[c],
             queue[c].size()
             ));
      end
      if (!eligible_before[c]) begin
        fail($sformatf("start of class %0d that was not eligible a cycle earlier", c));
      end
      if (!servable_before[c] && (config_settle == 0)) begin
        fail($sformatf("start of class %0d with a zero quantum", c));
      end
      if (pacer < CELL_ONE) begin
        fail($sformatf("start with only %0d in the pacer", pacer));
      end
      if (started_before) begin
        fail("two starts in consecutive cycles");
      end
      for (int e = 0; e < NUM_CLASSES; e++) begin
        if (eligible_before[e] && cfg.cls[e].strict && (e != int'(c)) && (config_settle == 0)) begin
          if (!cfg.cls[c].strict) begin
            fail($sformatf("round-robin class %0d started over eligible strict class %0d", c, e));
          end else if (level_key(class_t'(e)) > level_key(c)) begin
            fail($sformatf(
                 "strict class %0d (level %0d) started over class %0d (level %0d)",
                 c,
                 cfg.cls[c].level,
                 e,
                 cfg.cls[e].level
                 ));
          end
        end
      end
      begin
        read_t read;
        read.entry = queue[c].pop_front();
        // Cells leave back to back behind any still in progress
        read.beat_cycle = cycle + READ_TO_BEAT;
        if ((reads.size() != 0) && (reads[$].beat_cycle + CELL_BEATS > read.beat_cycle)) begin
          read.beat_cycle = reads[$].beat_cycle + CELL_BEATS;
        end
        reads.push_back(read);
      end
      last_read_cycle = cycle;
      starts[c]++;
    end else if (((eligible_before & servable_before) != '0) && (pacer >= CELL_ONE) && read_ready_now
                 && (config_settle == 0)
                 && !started_before && port_up) begin
      fail($sformatf(
           "no start with eligible classes %b, pacer %0d and read_ready", eligible_before, pacer));
    end

    // Events of the last cycle
    if (events.egress.credit_err != expect_credit_err) begin
      fail($sformatf("credit_err is %0b, expected %0b", events.egress.credit_err, expect_credit_err
           ));
    end
    if (events.egress.poison_drop != expect_poison_event) begin
      fail("poison_drop event missing or unexpected");
    end
    if (expect_poison_event) begin
      poison_drops_seen++;
    end
    if (events.egress.tx_cell != expect_tx_event) begin
      fail("tx_cell event missing or unexpected");
    end
    if (expect_tx_event && (events.egress.tx_class != expect_tx_class)) begin
      fail("tx_class wrong");
    end
    if (events.egress.credit_err) begin
      credit_errors_seen++;
    end
    if (events.egress.flush_drop != expect_flush_event) begin
      fail("flush_drop event missing or unexpected");
    end
    if (expect_flush_event && (events.egress.tx_class != expect_flush_class)) begin
      fail("class of the flush drop wrong");
    end
    if (expect_flush_event) begin
      flush_drops_seen++;
    end
    expect_credit_err = 1'b0;
    expect_poison_event = 1'b0;
    expect_tx_event = 1'b0;
    expect_flush_event = 1'b0;

    // First beat of the last cycle, due on tx in this one. It leaves only if
    // port_up was high in both cycles. Otherwise the cell was read before the
    // fall and is discarded and counted, and its events come a cycle later.
    if (first_pending) begin
      if (first_entry.poison) begin
        expect_poison_event = 1'b1;
      end else if (port_up && port_up_before) begin
        tx_expect.push_back(first_entry);
        expect_tx_event = 1'b1;
        expect_tx_class = first_entry.tclass;
      end else begin
        expect_flush_event = 1'b1;
        expect_flush_class = first_entry.tclass;
        if (port_up_before) begin
          pin_cuts_seen++;
        end
      end
    end
    first_pending = oq.beat_valid && oq.beat_sop;
    if (first_pending) begin
      first_entry = reads[0].entry;
    end
    if (oq.beat_valid && oq.beat_eop) begin
      void'(reads.pop_front());
    end

    // Transmit side
    if (tx_valid) begin
      if (tx_sop) begin
        if (tx_beat != 0) begin
          fail("tx_sop inside a cell");
        end
        if (tx_expect.size() == 0) begin
          fail("cell sent that was not expected");
        end
        tx_current = tx_expect.pop_front();
        if (!port_up) begin
          fail("cell started while the port is down");
        end
        outstanding[tx_current.tclass]++;
        if (tx_current.poison) begin
          fail("poisoned cell sent");
        end
        if (64'(outstanding[tx_current.tclass]) > model_loaded[tx_current.tclass]) begin
          fail($sformatf(
               "class %0d sent without a credit (%0d held downstream of %0d)",
               tx_current.tclass,
               outstanding[tx_current.tclass],
               model_loaded[tx_current.tclass]
               ));
        end
        begin
          credit_return_t item;
          item.tclass = tx_current.tclass;
          item.due = cycle + 64'(return_delay_min + below(return_delay_span));
          returns.push_back(item);
        end
        sent[tx_current.tclass]++;
        if (latency_probe) begin
          int latency;
          latency = int'(cycle - avail_rise_cycle);
          latency_min = (latency_min < 0 || latency < latency_min) ? latency : latency_min;
          latency_max = (latency > latency_max) ? latency : latency_max;
          latency_probe = 1'b0;
        end
      end else if (tx_beat == 0) begin
        fail("tx beat outside a cell");
      end
      if (tx_vc != tx_current.tclass) begin
        fail("tx_vc differs from the cell class");
      end
      if (tx_data != beat_pattern(tx_current.id, tx_beat)) begin
        fail($sformatf("tx_data of cell %0d beat %0d differs", tx_current.id, tx_beat));
      end
      if (tx_eop != (tx_beat == BEATS - 1)) begin
        fail("tx_eop misplaced");
      end
      tx_beat = (tx_beat + 1) % BEATS;
    end else if (tx_beat != 0) begin
      fail("gap inside a cell on tx");
    end

    // The receiver drops its state while the port is down
    if (!port_up) begin
      returns.delete();
      for (int k = 0; k < NUM_CLASSES; k++) begin
        outstanding[k] = 0;
      end
    end

    // Credit reference for the next cycle
    for (int k = 0; k < NUM_CLASSES; k++) begin
      longint unsigned base;
      if (!port_up) begin
        model_credit[k] = 0;
        model_loaded[k] = 0;
      end else if (rise) begin
        model_loaded[k] = 64'(cfg.cls[k].tx_credits);
        model_credit[k] = model_loaded[k];
      end else begin
        base = model_credit[k];
        if (start && (oq.read_class == class_t'(k))) begin
          base--;
        end
        if (refund && (oq.beat_class == class_t'(k)) && (base < model_loaded[k])) begin
          base++;
        end
        if (return_now && (return_class_now == class_t'(k))) begin
          if (base >= model_loaded[k]) begin
            expect_credit_err = 1'b1;
          end else begin
            base++;
          end
        end
        model_credit[k] = base;
      end
    end

    // Pacer reference for the next cycle
    if (!port_up) begin
      pacer = 0;
    end else begin
      pacer = pacer + 64'(cfg.port[port_id].rate_inc) + (refund ? CELL_ONE : 0)
          - (start ? CELL_ONE : 0);
      if (pacer > PACER_CAP) begin
        pacer = PACER_CAP;
      end
    end

    port_up_before  = port_up;
    eligible_before = eligible_now;
    servable_before = servable();
    started_before  = start;
    cycle++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (!failed) begin
        drive_cycle();
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (!failed && !rst_n) begin
        clear_model();
        cycle++;
      end else if (!failed) begin
        monitor_cycle();
      end
      if (cycle > watchdog) begin
        fail("watchdog");
      end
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

  // port_up follows the value set a cycle before, which the unit sees early
  // as port_up_next, as the CSR drives them
  always @(posedge clk) begin
    port_up <= port_up_ahead;
  end

  always_comb begin
    cfg.port_up = '0;
    cfg.port_up[port_id] = port_up;
    cfg.port_up_next = '0;
    cfg.port_up_next[port_id] = port_up_ahead;
  end

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_port_up(bit up);
    @(posedge clk);
    port_up_ahead <= up;
  endtask

  task automatic base_config();
    global_cfg_t glb;
    glb = '0;
    glb.class_enable = '1;
    cfg.glb  <= glb;
    cfg.port <= '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].rate_inc <= RATE_W'(below(1 << RATE_W));
    end
    cfg.port[port_id].rate_inc <= RATE_FULL;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg_t cls;
      cls = '0;
      cls.quantum = QUANTUM_W'(1);
      cls.tx_credits = TX_CREDIT_W'(64);
      cls.oq_limit = OQ_COUNT_W'(OQ_CELLS);
      cfg.cls[c] <= cls;
      arrival_permille[c] = 0;
      backlog_floor[c] = 0;
    end
    poison_permille = 0;
    stall_permille = 0;
    return_delay_min = 4;
    return_delay_span = 8;
    hold_returns = 1'b0;
    free_ready = 1'b0;
    inject_extra_return = 1'b0;
    junk_return_permille = 0;
  endtask

  task automatic set_backlog(int unsigned floor);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      backlog_floor[c] = floor;
    end
  endtask

  // Every class must be able to send for the queues to empty
  task automatic drain();
    cfg.glb.class_enable <= '1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      arrival_permille[c] = 0;
      backlog_floor[c] = 0;
      if (cfg.cls[c].quantum == '0) begin
        cfg.cls[c].quantum <= QUANTUM_W'(1);
      end
    end
    while (1) begin
      bit empty;
      empty = (reads.size() == 0) && (tx_beat == 0) && (tx_expect.size() == 0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        empty = empty && (queue[c].size() == 0);
      end
      if (empty) begin
        break;
      end
      @(posedge clk);
    end
    run(8);
  endtask

  // port_up falls at random points of saturated traffic, so that cells read
  // just before the fall reach the egress with the port down
  task automatic cut_phase(int unsigned cuts);
    $display("  cut phase from cycle %0d", cycle);
    base_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.cls[c].quantum <= QUANTUM_W'(1 + below(3));
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(64);
      arrival_permille[c] = 100;
    end
    stall_permille = 0;
    return_delay_min = 2;
    return_delay_span = 10;
    repeat (cuts) begin
      set_port_up(1'b1);
      run(40 + below(200));
      set_port_up(1'b0);
      run(20 + below(20));
    end
    set_port_up(1'b1);
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // Strict priority and mixed traffic with random stalls and credits
  task automatic mixed_phase(int unsigned cycles, bit any_cycle_ready);
    $display("  mixed phase from cycle %0d", cycle);
    base_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.cls[c].strict <= chance(400);
      cfg.cls[c].level <= level_t'(below(4));
      cfg.cls[c].quantum <= QUANTUM_W'(below(6));
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(1 + below(24));
      arrival_permille[c] = 5 + below(45);
    end
    cfg.glb.class_enable[below(NUM_CLASSES)] <= 1'b0;
    poison_permille = 30;
    stall_permille = 300;
    free_ready = any_cycle_ready;
    return_delay_min = 2;
    return_delay_span = 60;
    set_port_up(1'b1);
    run(cycles);
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // Mostly strict classes on few levels, so that ties are frequent
  task automatic strict_phase(int unsigned cycles);
    $display("  strict phase from cycle %0d", cycle);
    base_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.cls[c].strict <= chance(800);
      cfg.cls[c].level <= level_t'(below(3));
      cfg.cls[c].quantum <= QUANTUM_W'(1 + below(3));
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(1 + below(6));
      arrival_permille[c] = 10 + below(60);
    end
    stall_permille = 200;
    return_delay_min = 4;
    return_delay_span = 40;
    set_port_up(1'b1);
    run(cycles);
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // DWRR shares on saturated classes, with or without a strict class taking
  // part of the bandwidth
  task automatic share_phase(int unsigned cells, bit with_strict);
    longint unsigned baseline[NUM_CLASSES];
    longint unsigned measured;
    longint unsigned quantum_sum;
    int unsigned quantum[NUM_CLASSES];
    int unsigned quantum_max;
    class_t strict_class;

    $display("  share phase from cycle %0d", cycle);
    base_config();
    quantum_sum  = 0;
    quantum_max  = 0;
    strict_class = class_t'(below(NUM_CLASSES));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      quantum[c] = 1 + below(12);
      if (c == 2) begin
        quantum[c] = 0;
      end
      cfg.cls[c].quantum <= QUANTUM_W'(quantum[c]);
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(1000);
    end
    if (with_strict) begin
      cfg.cls[strict_class].strict <= 1'b1;
      quantum[strict_class] = 0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      quantum_sum += quantum[c];
      quantum_max = (quantum[c] > quantum_max) ? quantum[c] : quantum_max;
    end
    set_port_up(1'b1);
    set_backlog(4);
    if (with_strict) begin
      backlog_floor[strict_class] = 0;
      arrival_permille[strict_class] = 60;
    end
    run(400);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      baseline[c] = starts[c];
    end
    measured = 0;
    while (1) begin
      @(posedge clk);
      measured = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!with_strict || (c != strict_class)) begin
          measured += starts[c] - baseline[c];
        end
      end
      if (measured >= 64'(cells)) begin
        break;
      end
    end
    // A round-robin schedule stays within one quantum of its ideal share at
    // every round boundary, so two largest quanta plus one cell is allowed.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real ideal;
      real got;
      if (with_strict && (c == strict_class)) begin
        continue;
      end
      ideal = real'(measured) * real'(quantum[c]) / real'(quantum_sum);
      got   = real'(starts[c] - baseline[c]);
      $display("  class %0d quantum %0d: %0d cells, ideal %0.1f", c, quantum[c],
               starts[c] - baseline[c], ideal);
      if ((got > ideal + real'(2 * quantum_max + 1)) || (got < ideal - real'(2 * quantum_max + 1))) begin
        fail($sformatf("class %0d got %0.0f cells of %0d, ideal %0.1f", c, got, measured, ideal));
      end
    end
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // Pacing at a configured rate over a long saturated run
  task automatic pace_phase(int unsigned rate_inc, int unsigned cycles);
    longint unsigned first;
    longint unsigned count;
    longint unsigned begin_cycle;
    real expected_cells;
    real error;

    $display("  pace phase from cycle %0d", cycle);
    base_config();
    cfg.port[port_id].rate_inc <= RATE_W'(rate_inc);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(1000);
      cfg.cls[c].quantum <= QUANTUM_W'(1 + below(4));
    end
    poison_permille = 20;
    set_backlog(3);
    set_port_up(1'b1);
    run(200);
    first = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      first += sent[c];
    end
    begin_cycle = cycle;
    run(cycles);
    count = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      count += sent[c];
    end
    count -= first;
    expected_cells = real'(cycle - begin_cycle) * real'(rate_inc) / real'(CELL_ONE);
    error = (real'(count) - expected_cells) / expected_cells;
    $display(
        "  rate_inc %0d (%0.1f Gb/s): %0d cells sent in %0d cycles, expected %0.1f, error %0.3f %%",
        rate_inc, real'(rate_inc) * 425.0e6 * 2048.0 / 65536.0 / 1.0e9, count, cycle - begin_cycle,
        expected_cells, error * 100.0);
    if ((error > 0.01) || (error < -0.01)) begin
      fail($sformatf("paced rate off by %0.3f %% at rate_inc %0d", error * 100.0, rate_inc));
    end
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // Credit accounting: exhaustion, reload at port_up, an extra return
  task automatic credit_phase();
    int unsigned credits[NUM_CLASSES];
    longint unsigned baseline[NUM_CLASSES];
    longint unsigned errors_before;

    $display("  credit phase from cycle %0d", cycle);
    base_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credits[c] = 1 + below(8);
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(credits[c]);
      cfg.cls[c].quantum <= QUANTUM_W'(1 + below(3));
    end
    junk_return_permille = 200;
    run(20);
    junk_return_permille = 0;

    // With no return every class sends exactly its credits
    hold_returns = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      baseline[c] = sent[c];
    end
    set_port_up(1'b1);
    set_backlog(2);
    run(400);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (sent[c] - baseline[c] != 64'(credits[c])) begin
        fail($sformatf(
             "class %0d sent %0d cells on %0d credits", c, sent[c] - baseline[c], credits[c]));
      end
    end

    // Extra return on a class whose credits are all home: ignored and counted
    hold_returns = 1'b0;
    drain();
    run(200);
    errors_before = credit_errors_seen;
    extra_return_class = class_t'(below(NUM_CLASSES));
    inject_extra_return = 1'b1;
    run(4);
    if (credit_errors_seen != errors_before + 1) begin
      fail("extra credit return not flagged");
    end
    hold_returns = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      baseline[c] = sent[c];
    end
    set_backlog(2);
    run(400);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (sent[c] - baseline[c] != 64'(credits[c])) begin
        fail($sformatf(
             "class %0d sent %0d cells on %0d credits after an extra return",
             c,
             sent[c] - baseline[c],
             credits[c]
             ));
      end
    end

    // Port down with cells waiting: nothing is sent and returns are ignored,
    // then new credits load on the rise
    set_port_up(1'b0);
    junk_return_permille = 300;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credits[c] = 1 + below(8);
      cfg.cls[c].tx_credits <= TX_CREDIT_W'(credits[c]);
    end
    run(100);
    junk_return_permille = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      baseline[c] = sent[c];
    end
    set_port_up(1'b1);
    run(400);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (sent[c] - baseline[c] != 64'(credits[c])) begin
        fail(
            $sformatf(
            "class %0d sent %0d cells on %0d reloaded credits", c, sent[c] - baseline[c], credits[c]
            ));
      end
    end
    hold_returns = 1'b0;
    set_backlog(0);
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // Zero-load latency: single cells into an empty queue at random phases
  task automatic latency_phase(int unsigned samples);
    $display("  latency phase from cycle %0d", cycle);
    base_config();
    set_port_up(1'b1);
    run(20);
    for (int s = 0; s < samples; s++) begin
      run(below(4));
      probe_pending = 1'b1;
      run(30);
      if (latency_probe) begin
        fail("isolated cell was not sent");
      end
    end
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic reset_phase();
    $display("  reset phase from cycle %0d", cycle);
    base_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      arrival_permille[c] = 100;
    end
    set_port_up(1'b1);
    run(300 + below(100));
    @(posedge clk);
    rst_n   <= 1'b0;
    port_up <= 1'b0;
    run(3);
    rst_n   <= 1'b1;
    port_up <= 1'b1;
    run(600);
    drain();
    set_port_up(1'b0);
    run(8);
  endtask

  initial begin
    longint unsigned total;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "egress_sched";
    end
    if (!$value$plusargs("seed=%s", seed_name)) begin
      seed_name = "egress_sched_default";
    end
    rng_state = mcq_unit_random_pkg::seed_from_name(seed_name);
    watchdog = 2000000;
    failed = 1'b0;
    cycle = 0;
    next_id = 0;
    latency_probe = 1'b0;
    probe_pending = 1'b0;
    latency_min = -1;
    latency_max = -1;
    credit_errors_seen = 0;
    poison_drops_seen = 0;
    flush_drops_seen = 0;
    pin_cuts_seen = 0;
    first_pending = 1'b0;
    port_up = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      starts[c] = 0;
      sent[c]   = 0;
    end
    port_id = port_t'(below(NUM_PORTS));
    $display("%s: seed %s, %0d ports, port %0d", test_name, seed_name, NUM_PORTS, port_id);
    base_config();
    clear_model();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run(4);

    latency_phase(40);
    mixed_phase(40000, 1'b0);
    strict_phase(20000);
    share_phase(6000, 1'b0);
    share_phase(6000, 1'b1);
    pace_phase(15059, 60000);
    pace_phase(7530, 60000);
    pace_phase(1882, 120000);
    credit_phase();
    reset_phase();
    cut_phase(60);
    mixed_phase(20000, 1'b1);

    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total += sent[c];
    end
    if (poison_drops_seen == 0) begin
      fail("no poisoned cell was seen");
    end
    if (flush_drops_seen == 0) begin
      fail("no cell was cut by a port_up fall");
    end
    if (pin_cuts_seen == 0) begin
      fail("no first beat reached the pins in the cycle port_up fell");
    end
    $display("  cells discarded at a port_up fall %0d, %0d of them at the pins", flush_drops_seen,
             pin_cuts_seen);
    $display("  cells sent %0d, poisoned cells dropped %0d, credit errors %0d", total,
             poison_drops_seen, credit_errors_seen);
    $display("  zero-load latency, cell_avail to first tx beat: %0d to %0d cycles", latency_min,
             latency_max);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
