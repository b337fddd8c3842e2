// Crossbar testbench: random matchings on both planes, a read-out driver with
// the input buffers' timing, and a reference model of every output beat
module mcq_crossbar_tb;
  import mcq_pkg::*;

  localparam int unsigned PLANES = 2;
  localparam int unsigned WORDS = DATA_W / 32;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned ISSUES_KEPT = 4;

  // Ends a failing run with a non-zero exit status and no trailing output
  import "DPI-C" function void exit(int code);

  typedef struct packed {
    logic   valid;
    class_t tclass;
    logic   mcast;
    logic   poison;
  } cell_t;

  typedef struct packed {
    logic [31:0]                cycle;
    issue_out_t [NUM_PORTS-1:0] by_output;
    cell_t [NUM_PORTS-1:0]      cells;
  } issue_record_t;

  logic clk;
  logic rst_n;

  mcq_issue_if issue ();
  mcq_beat_if readout[NUM_PORTS] ();
  mcq_beat_if xbar[NUM_PORTS] ();

  xbar_beat_t [NUM_PORTS-1:0][PLANES-1:0] readout_drive;
  xbar_beat_t [NUM_PORTS-1:0][PLANES-1:0] xbar_seen;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign readout[i].beat = readout_drive[i];
    assign xbar_seen[i] = xbar[i].beat;
  end

  mcq_crossbar u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .issue  (issue.sink),
      .readout(readout),
      .xbar   (xbar)
  );

  // Run control
  string                                     seed_name;
  int unsigned                               run_cycles;
  int unsigned                               cycle;
  bit                                        passed;

  // Stimulus
  phase_t                                    phase;
  int unsigned                               match_percent;
  int unsigned                               mode_left;
  int unsigned                               reset_left;
  int unsigned                               next_reset;
  logic          [         31:0]             last_reset_cycle;
  issue_record_t                             issued             [ PLANES] [$];

  // Read-out beats driven in the last cycles
  xbar_beat_t    [NUM_PORTS-1:0][PLANES-1:0] driven             [HISTORY];

  // Results
  int unsigned                               beats_checked;
  int unsigned                               transfers_seen;
  int unsigned                               shared_inputs;
  int unsigned                               broadcasts;
  int unsigned                               resets_done;
  int unsigned                               issues_after_reset;
  int unsigned                               issues_in_reset;

  function automatic string test_name();
    return $sformatf("crossbar_p%0d", NUM_PORTS);
  endfunction

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name(), reason);
    exit(1);
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < WORDS; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic xbar_beat_t idle_beat();
    xbar_beat_t beat;
    beat.valid  = 1'b0;
    beat.sop    = chance(50);
    beat.eop    = chance(50);
    beat.tclass = class_t'($urandom());
    beat.mcast  = chance(50);
    beat.poison = chance(50);
    beat.data   = random_data();
    return beat;
  endfunction

  // Reference: the beat output j of plane p must show in cycle c
  function automatic xbar_beat_t expected_beat(int unsigned j, int unsigned p, int unsigned c);
    xbar_beat_t  beat;
    int unsigned issue_cycle;
    int unsigned age;
    beat = '0;
    foreach (issued[p][k]) begin
      issue_cycle = issued[p][k].cycle;
      age = c - issue_cycle;
      if (issue_cycle > last_reset_cycle && age >= ISSUE_TO_OQ && age < ISSUE_TO_OQ + BEATS &&
          issued[p][k].by_output[j].valid) begin
        beat = driven[(c-1)%HISTORY][issued[p][k].by_output[j].src][p];
      end
    end
    return beat;
  endfunction

  task automatic check_outputs(int unsigned c);
    xbar_beat_t want;
    for (int p = 0; p < PLANES; p++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        want = expected_beat(j, p, c);
        if (xbar_seen[j][p].valid !== want.valid) begin
          fail($sformatf(
               "output %0d plane %0d cycle %0d: valid %b, expected %b",
               j,
               p,
               c,
               xbar_seen[j][p].valid,
               want.valid
               ));
        end
        if (want.valid) begin
          if (xbar_seen[j][p] !== want) begin
            fail($sformatf(
                 "output %0d plane %0d cycle %0d: beat differs (sop %b eop %b class %0d)",
                 j,
                 p,
                 c,
                 xbar_seen[j][p].sop,
                 xbar_seen[j][p].eop,
                 xbar_seen[j][p].tclass
                 ));
          end
          beats_checked++;
          if (want.sop) transfers_seen++;
        end
      end
    end
  endtask

  // A random matching for plane p, issued in cycle c
  task automatic make_issue(bit p, int unsigned c);
    issue_record_t record;
    cell_t [NUM_PORTS-1:0] cells;
    logic [NUM_PORTS-1:0][PORT_W:0] users;
    issue_in_t [NUM_PORTS-1:0] by_input;
    port_t hot_input;
    bit everyone;
    record.cycle = c;
    hot_input = port_t'($urandom() % NUM_PORTS);
    everyone = chance(3);
    users = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      cells[i].valid  = 1'b0;
      cells[i].tclass = class_t'($urandom());
      cells[i].mcast  = 1'b0;
      cells[i].poison = chance(5);
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      record.by_output[j].valid = everyone || chance(match_percent);
      record.by_output[j].src = everyone || chance(25) ? hot_input :
          port_t'($urandom() % NUM_PORTS);
      record.by_output[j].tclass = cells[record.by_output[j].src].tclass;
      record.by_output[j].mcast = 1'b0;
      if (record.by_output[j].valid) users[record.by_output[j].src] += 1'b1;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      cells[i].valid = users[i] != 0;
      cells[i].mcast = users[i] > 1;
      if (users[i] > 1) shared_inputs++;
    end
    if (everyone) broadcasts++;
    for (int j = 0; j < NUM_PORTS; j++) begin
      record.by_output[j].mcast = cells[record.by_output[j].src].mcast;
    end

    record.cells = cells;
    issue.valid <= 1'b1;
    issue.plane <= p;
    issue.by_output <= record.by_output;
    for (int i = 0; i < NUM_PORTS; i++) begin
      by_input[i].valid  = cells[i].valid;
      by_input[i].dest   = port_t'($urandom());
      by_input[i].tclass = cells[i].tclass;
      by_input[i].mcast  = cells[i].mcast;
    end
    issue.by_input <= by_input;
    issued[p].push_back(record);
    if (issued[p].size() > ISSUES_KEPT) void'(issued[p].pop_front());
  endtask

  // Read-out of every input in cycle c, IB_RD_LAT cycles after its issue
  task automatic drive_readout(int unsigned c);
    xbar_beat_t beat;
    cell_t source;
    int unsigned issue_cycle;
    int unsigned offset;
    for (int p = 0; p < PLANES; p++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        beat = idle_beat();
        foreach (issued[p][k]) begin
          issue_cycle = issued[p][k].cycle;
          source = issued[p][k].cells[i];
          offset = c - issue_cycle - IB_RD_LAT;
          if (c >= issue_cycle + IB_RD_LAT && offset < BEATS && source.valid) begin
            beat.valid  = 1'b1;
            beat.sop    = offset == 0;
            beat.eop    = offset == BEATS - 1;
            beat.tclass = source.tclass;
            beat.mcast  = source.mcast;
            beat.poison = source.poison;
          end
        end
        driven[c%HISTORY][i][p] = beat;
      end
    end

    // Assigned whole, once. Verilator 5.052 dropped the updates of one plane
    // when this array took element-wise nonblocking assignments in the loop.
    readout_drive <= driven[c%HISTORY];
  endtask

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    int unsigned seed;
    seed = 32'h811C9DC5;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    for (int k = 0; k < seed_name.len(); k++) begin
      seed = (seed ^ 32'(seed_name.getc(k))) * 32'h0100_0193;
    end
    void'($urandom(seed));
    $display("%s seed %s cycles %0d", test_name(), seed_name, run_cycles);

    rst_n = 1'b0;
    issue.valid = 1'b0;
    issue.plane = 1'b0;
    issue.by_output = '0;
    issue.by_input = '0;
    for (int i = 0; i < NUM_PORTS; i++) readout_drive[i] = '0;
    reset_left = 3;
    next_reset = 2000 + $urandom() % 5000;
    match_percent = 60;
    mode_left = 500;
    phase = '0;
    cycle = 0;
    last_reset_cycle = 0;

    // Cycle c is the cycle driven right after edge c
    forever begin
      @(posedge clk);
      cycle++;

      // Outputs of the cycle before this edge
      if (cycle > 2) check_outputs(cycle - 1);
      if (!rst_n) last_reset_cycle = cycle - 1;

      // Slot phase as the slot timer keeps it
      phase = !rst_n ? phase_t'(0) : phase + 1'b1;

      if (mode_left == 0) begin
        match_percent = chance(30) ? 100 : 10 + $urandom() % 90;
        mode_left = 200 + $urandom() % 2000;
      end else begin
        mode_left--;
      end

      // Core reset pulses in mid-traffic
      if (reset_left > 0) begin
        reset_left--;
      end else if (cycle == next_reset && cycle < run_cycles) begin
        reset_left = 1 + $urandom() % 4;
        resets_done++;
        next_reset = cycle + 2000 + $urandom() % 4000;
      end
      rst_n <= reset_left == 0;

      // Matchings at the fixed phases, noise while in reset
      issue.valid <= 1'b0;
      issue.plane <= 1'($urandom());
      if (cycle < run_cycles) begin
        if (reset_left != 0) begin
          if (chance(70)) begin
            issue.valid <= 1'b1;
            issue.by_output <= {NUM_PORTS{issue_out_t'({
              1'b1, PORT_W'($urandom()), 5'($urandom())
            })}};
            issues_in_reset++;
          end
        end else if (!chance(10)) begin
          if (phase == ISSUE_PHASE_A) make_issue(0, cycle);
          if (phase == ISSUE_PHASE_B) begin
            make_issue(1, cycle);
            if (!rst_n) issues_after_reset++;
          end
        end
      end
      drive_readout(cycle);

      if (cycle == run_cycles + 20) finish_run();
    end
  end

  // Watchdog
  initial begin
    wait (run_cycles != 0);
    repeat (run_cycles + 1000) @(posedge clk);
    fail("watchdog");
  end

  task automatic finish_run();
    $display("beats %0d transfers %0d shared inputs %0d broadcasts %0d resets %0d", beats_checked,
             transfers_seen, shared_inputs, broadcasts, resets_done);
    $display("issues in the first cycle after reset %0d, issue noise in reset %0d",
             issues_after_reset, issues_in_reset);
    if (transfers_seen < 1000 || shared_inputs == 0 || broadcasts == 0 || resets_done < 2 ||
        issues_after_reset == 0 || issues_in_reset == 0) begin
      fail("a stimulus class was not exercised");
    end
    passed = 1'b1;
    $finish;
  endtask

  final begin
    if (passed) begin
      $display("PASS %s", test_name());
    end else begin
      $display("FAIL %s: ended before the checks completed", test_name());
      exit(1);
    end
  end

endmodule
