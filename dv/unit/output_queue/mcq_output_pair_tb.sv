// Output queue and egress scheduler of one port together, from crossbar beats to tx
module mcq_output_pair_tb;
  import mcq_pkg::*;

  localparam int unsigned ISSUE_LAG = 18;
  localparam int unsigned HISTORY = 32;
  // Last beat into the output queue to first beat on tx, at zero load
  localparam int unsigned LINK_TO_TX_BUDGET = 12;

  typedef struct packed {
    int unsigned                  id;
    class_t                       tclass;
    logic                         poison;
    logic [BEATS-1:0][DATA_W-1:0] data;
    longint unsigned              issue_cycle;
  } cell_t;

  typedef struct packed {
    class_t          tclass;
    longint unsigned due;
  } credit_return_t;

  logic   clk;
  logic   rst_n;
  phase_t phase;
  port_t  port_id;

  mcq_cfg_if cfg ();
  mcq_issue_if issue ();
  mcq_beat_if xbar ();
  mcq_bp_if bp_link ();
  mcq_oq_egress_if oq_egress ();
  mcq_event_if events ();
  mcq_flush_if flush ();

  assign flush.request = '0;

  logic tx_valid;
  logic tx_sop;
  logic tx_eop;
  logic [CLASS_W-1:0] tx_vc;
  logic [DATA_W-1:0] tx_data;
  logic tx_credit_valid;
  logic [CLASS_W-1:0] tx_credit_vc;

  mcq_output_queue u_output_queue (
      .clk    (clk),
      .port_id(port_id),
      .rst_n  (rst_n),
      .phase  (phase),
      .cfg    (cfg.unit),
      .issue  (issue.sink),
      .xbar   (xbar.dst),
      .bp     (bp_link.oq),
      .egress (oq_egress.oq),
      .flush  (flush.oq),
      .events (events.oq_unit)
  );

  mcq_egress_sched u_egress_sched (
      .clk            (clk),
      .port_id        (port_id),
      .rst_n          (rst_n),
      .phase          (phase),
      .cfg            (cfg.unit),
      .oq             (oq_egress.egress),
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

  string test_name;
  string seed_name;
  longint unsigned cycle;
  int unsigned run_cycles;
  bit failed;
  bit traffic_on;
  bit isolated;
  int unsigned issue_permille;

  cell_t flight[2][$];
  cell_t expected[NUM_CLASSES][$];
  class_mask_t bp_history[HISTORY];
  credit_return_t returns[$];
  int unsigned outstanding[NUM_CLASSES];
  int unsigned next_id;
  bit issue_cell_valid;
  cell_t issue_cell;
  cell_t tx_current;
  int unsigned tx_beat;
  longint unsigned last_arrival;
  bit probe_open;
  int latency_min;
  int latency_max;
  longint unsigned cells_sent;
  longint unsigned cells_poisoned;

  task automatic fail(string reason);
    if (!failed) begin
      $display("FAIL %s: cycle %0d: %s", test_name, cycle, reason);
    end
    failed = 1'b1;
    $fatal(1, "FAIL %s", test_name);
  endtask

  function automatic int unsigned history_index(int unsigned back);
    return 32'((cycle + 64'(HISTORY) - 64'(back)) % 64'(HISTORY));
  endfunction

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
    return tx_beat == 0;
  endfunction

  // Driver: matchings, crossbar beats and downstream credit returns
  task automatic drive_cycle();
    class_mask_t allowed;
    issue_out_t [NUM_PORTS-1:0] by_output;
    xbar_beat_t [1:0] beats;
    bit in_flight;

    issue_cell_valid = 1'b0;
    by_output = '0;
    beats = '0;
    in_flight = (flight[0].size() != 0) || (flight[1].size() != 0);
    issue.valid <= 1'b0;
    issue.plane <= 1'b0;
    if (rst_n && traffic_on && ((phase == ISSUE_PHASE_A) || (phase == ISSUE_PHASE_B))
        && (!isolated || (!in_flight && model_empty() && chance(
            issue_permille
        )))) begin
      allowed = ~bp_history[history_index(ISSUE_LAG)];
      if ((allowed != '0) && (isolated || chance(issue_permille))) begin
        int unsigned pick;
        pick = below($countones(allowed));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (allowed[c]) begin
            if (pick == 0) begin
              issue_cell.tclass = class_t'(c);
            end
            pick--;
          end
        end
        issue_cell.id = next_id;
        issue_cell.poison = chance(15);
        for (int b = 0; b < BEATS; b++) begin
          for (int w = 0; w < DATA_W / 32; w++) begin
            issue_cell.data[b][w*32+:32] = rand32();
          end
        end
        issue_cell.issue_cycle = cycle;
        issue_cell_valid = 1'b1;
        by_output[port_id].valid = 1'b1;
        by_output[port_id].tclass = issue_cell.tclass;
      end
      issue.valid <= issue_cell_valid;
      issue.plane <= (phase == ISSUE_PHASE_B);
    end
    issue.by_output <= by_output;
    issue.by_input  <= '0;

    for (int p = 0; p < 2; p++) begin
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
          beats[p].poison = flight[p][0].poison && (b == BEATS - 1);
          beats[p].data = flight[p][0].data[b];
        end
      end
    end
    xbar.beat <= beats;

    tx_credit_valid <= 1'b0;
    tx_credit_vc <= '0;
    if (rst_n && (returns.size() != 0) && (returns[0].due <= cycle)) begin
      outstanding[returns[0].tclass]--;
      tx_credit_valid <= 1'b1;
      tx_credit_vc <= returns[0].tclass;
      returns.pop_front();
    end
  endtask

  // Monitor: cells in, cells out, order and data per class
  task automatic monitor_cycle();
    bp_history[history_index(0)] = bp_link.bp;

    if (issue.valid && issue.by_output[port_id].valid) begin
      if (!issue_cell_valid) begin
        fail("issue without a bench cell");
      end
      flight[issue.plane].push_back(issue_cell);
      next_id++;
    end

    for (int p = 0; p < 2; p++) begin
      if (xbar.beat[p].valid && xbar.beat[p].eop) begin
        cell_t entry;
        entry = flight[p].pop_front();
        if (entry.poison) begin
          cells_poisoned++;
        end else begin
          expected[entry.tclass].push_back(entry);
          last_arrival = cycle;
          probe_open   = isolated;
        end
      end
    end

    if (tx_valid) begin
      if (tx_sop) begin
        if (tx_beat != 0) begin
          fail("tx_sop inside a cell");
        end
        if (expected[tx_vc].size() == 0) begin
          fail($sformatf("class %0d cell sent that was never stored", tx_vc));
        end
        tx_current = expected[tx_vc].pop_front();
        if (tx_current.poison) begin
          fail("poisoned cell sent");
        end
        outstanding[tx_vc]++;
        if (outstanding[tx_vc] > 32'(cfg.cls[tx_vc].tx_credits)) begin
          fail($sformatf("class %0d sent without a credit", tx_vc));
        end
        begin
          credit_return_t item;
          item.tclass = tx_vc;
          item.due = cycle + 64'(3 + below(30));
          returns.push_back(item);
        end
        cells_sent++;
        if (probe_open) begin
          int latency;
          latency = int'(cycle - last_arrival);
          latency_min = (latency_min < 0 || latency < latency_min) ? latency : latency_min;
          latency_max = (latency > latency_max) ? latency : latency_max;
          probe_open = 1'b0;
        end
      end else if (tx_beat == 0) begin
        fail("tx beat outside a cell");
      end
      if (tx_vc != tx_current.tclass) begin
        fail("tx_vc changed inside a cell");
      end
      if (tx_data != tx_current.data[tx_beat]) begin
        fail($sformatf("cell %0d beat %0d data differs", tx_current.id, tx_beat));
      end
      if (tx_eop != (tx_beat == BEATS - 1)) begin
        fail("tx_eop misplaced");
      end
      tx_beat = (tx_beat + 1) % BEATS;
    end else if (tx_beat != 0) begin
      fail("gap inside a cell on tx");
    end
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
      if (!failed && rst_n) begin
        monitor_cycle();
      end else begin
        cycle++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  initial begin
    global_cfg_t glb;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "output_pair";
    end
    if (!$value$plusargs("seed=%s", seed_name)) begin
      seed_name = "output_pair_default";
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 60000;
    end
    rng_state = mcq_unit_random_pkg::seed_from_name(seed_name);
    failed = 1'b0;
    cycle = 0;
    next_id = 0;
    tx_beat = 0;
    probe_open = 1'b0;
    latency_min = -1;
    latency_max = -1;
    cells_sent = 0;
    cells_poisoned = 0;
    traffic_on = 1'b0;
    isolated = 1'b0;
    issue_permille = 0;
    for (int h = 0; h < HISTORY; h++) begin
      bp_history[h] = '1;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      outstanding[c] = 0;
    end
    port_id = port_t'(below(NUM_PORTS));
    $display("%s: seed %s, %0d ports, port %0d", test_name, seed_name, NUM_PORTS, port_id);

    glb = '0;
    glb.class_enable = '1;
    cfg.glb <= glb;
    cfg.port <= '0;
    cfg.port[port_id].rate_inc <= RATE_W'(15059);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg_t cls;
      cls = '0;
      cls.strict = chance(250);
      cls.level = level_t'(below(4));
      cls.quantum = QUANTUM_W'(1 + below(8));
      cls.tx_credits = TX_CREDIT_W'(2 + below(30));
      cls.oq_limit = OQ_COUNT_W'(OQ_HEADROOM + 20 + below(OQ_CELLS - OQ_HEADROOM - 19));
      cfg.cls[c] <= cls;
    end
    cfg.port_up <= '0;
    cfg.port_up_next <= '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cfg.port_up[port_id] <= 1'b1;
    cfg.port_up_next[port_id] <= 1'b1;
    repeat (4) @(posedge clk);
    traffic_on = 1'b1;

    // Isolated cells at random phases for the zero-load latency
    isolated = 1'b1;
    issue_permille = 300;
    repeat (3000) @(posedge clk);

    // Saturated run with back-pressure
    isolated = 1'b0;
    issue_permille = 900;
    repeat (run_cycles) @(posedge clk);

    traffic_on = 1'b0;
    repeat (8000) begin
      @(posedge clk);
      if (model_empty()) begin
        break;
      end
    end
    if (!model_empty()) begin
      fail("cells left after the drain");
    end
    if ((latency_max < 0) || (latency_max > int'(LINK_TO_TX_BUDGET))) begin
      fail($sformatf(
           "zero-load latency %0d cycles over the %0d-cycle budget", latency_max, LINK_TO_TX_BUDGET
           ));
    end
    $display("  cells sent %0d, poisoned and dropped %0d", cells_sent, cells_poisoned);
    $display(
        "  zero-load latency, last beat into the output queue to first tx beat: %0d to %0d cycles",
        latency_min, latency_max);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
