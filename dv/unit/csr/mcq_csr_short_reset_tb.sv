// Unit bench of mcq_csr: register resets of a single cycle in mid-traffic.
//
// Every port sees a dense random event stream while csr_rst_n drops for
// exactly one cycle at random points, which is the shortest reset the
// synchronizer passes. After each reset the bench lets the events run again,
// then stops them and reads every counter. A counter must hold exactly the
// events presented since that reset, counted by the bench's own model from
// the counter table of the specification.
module mcq_csr_short_reset_tb;
  import mcq_pkg::*;
  import mcq_unit_random_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned KINDS = 8;
  localparam int unsigned WORDS = (NUM_CLASSES + 1) * NUM_PORTS;
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned APB_WAIT_MAX = 64;
  // Shortest register reset allowed after power-up
  localparam int unsigned POWER_UP_RESET_CYCLES = 64;
  localparam logic [APB_ADDR_W-1:0] CLASS_COUNTER_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] PORT_COUNTER_BASE = 16'h8000;

  logic                               clk;
  logic                               core_rst_n;
  logic                               csr_next_rst_n;
  logic                               csr_rst_n = 1'b0;
  logic              [APB_ADDR_W-1:0] paddr;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic              [APB_DATA_W-1:0] pwdata;
  logic              [           3:0] pstrb;
  logic              [           2:0] pprot;
  logic              [APB_DATA_W-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;

  ingress_events_t   [ NUM_PORTS-1:0] ev_ingress;
  admission_events_t [ NUM_PORTS-1:0] ev_admission;
  buffer_events_t    [ NUM_PORTS-1:0] ev_buffer;
  oq_events_t        [ NUM_PORTS-1:0] ev_oq;
  egress_events_t    [ NUM_PORTS-1:0] ev_egress;

  mcq_cfg_if cfg ();
  mcq_event_if events[NUM_PORTS] ();
  mcq_flush_if flush[NUM_PORTS] ();

  // Every unit answers a flush request at once
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flush
    assign flush[p].buffer_done = flush[p].request;
    assign flush[p].oq_done     = flush[p].request[p];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_events
    assign events[p].ingress   = ev_ingress[p];
    assign events[p].admission = ev_admission[p];
    assign events[p].buffer    = ev_buffer[p];
    assign events[p].oq        = ev_oq[p];
    assign events[p].egress    = ev_egress[p];
  end

  mcq_csr dut (
      .clk           (clk),
      .core_rst_n    (core_rst_n),
      .csr_rst_n     (csr_rst_n),
      .csr_next_rst_n(csr_next_rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .cfg           (cfg.csr),
      .events        (events),
      .flush         (flush)
  );

  string           run_name;
  string           seed_name;
  longint unsigned rng;
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     rounds;
  int unsigned     checked_reads;
  int unsigned     nonzero_reads;
  bit              events_on;

  // Model counts since the last register reset
  longint unsigned class_count   [NUM_PORTS][NUM_CLASSES] [KINDS];
  longint unsigned port_count    [NUM_PORTS][      KINDS];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(next_random(rng) % longint'(range));
  endfunction

  function automatic logic chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  function automatic void clear_model();
    foreach (class_count[p, c, k]) class_count[p][c][k] = 0;
    foreach (port_count[p, k]) port_count[p][k] = 0;
  endfunction

  // Counter table of the specification, applied to one cycle's events
  function automatic void count_events();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ev_admission[p].rx_cell) class_count[p][ev_admission[p].rx_class][0]++;
      if (ev_egress[p].tx_cell) class_count[p][ev_egress[p].tx_class][1]++;
      if (ev_admission[p].congestion_drop) class_count[p][ev_admission[p].drop_class][2]++;
      if (ev_ingress[p].nodest_drop) class_count[p][ev_ingress[p].nodest_class][3]++;
      if (ev_buffer[p].quarantine_drop) class_count[p][ev_buffer[p].quarantine_class][4]++;
      if (ev_oq[p].poison_drop) class_count[p][ev_oq[p].poison_class][6]++;
      if (ev_ingress[p].crc_err) port_count[p][0]++;
      if (ev_ingress[p].framing_err) port_count[p][1]++;
      if (ev_ingress[p].class_err) port_count[p][2]++;
      if (ev_admission[p].protocol_err) port_count[p][3]++;
      if (ev_ingress[p].disabled_drop) port_count[p][4]++;
      if (ev_egress[p].credit_err) port_count[p][5]++;
      if (ev_egress[p].poison_drop) port_count[p][6]++;
      port_count[p][7] += longint'(ev_buffer[p].ecc_corrected) +
          longint'(ev_buffer[p].ptr_corrected) + longint'(ev_oq[p].ecc_corrected);
    end
  endfunction

  // Dense events, so the accumulators are rarely empty
  task automatic drive_events();
    for (int p = 0; p < NUM_PORTS; p++) begin
      ev_ingress[p]   <= '0;
      ev_admission[p] <= '0;
      ev_buffer[p]    <= '0;
      ev_oq[p]        <= '0;
      ev_egress[p]    <= '0;
      if (events_on) begin
        ev_ingress[p].crc_err           <= chance(30);
        ev_ingress[p].framing_err       <= chance(30);
        ev_ingress[p].class_err         <= chance(30);
        ev_ingress[p].disabled_drop     <= chance(30);
        ev_ingress[p].nodest_drop       <= chance(40);
        ev_ingress[p].nodest_class      <= class_t'(pick(NUM_CLASSES));
        ev_admission[p].rx_cell         <= chance(70);
        ev_admission[p].rx_class        <= class_t'(pick(NUM_CLASSES));
        ev_admission[p].congestion_drop <= chance(40);
        ev_admission[p].quarantine_drop <= chance(30);
        ev_admission[p].drop_class      <= class_t'(pick(NUM_CLASSES));
        ev_admission[p].protocol_err    <= chance(30);
        ev_buffer[p].ecc_corrected      <= chance(40);
        ev_buffer[p].ptr_corrected      <= chance(40);
        ev_buffer[p].quarantine_drop    <= chance(30);
        ev_buffer[p].quarantine_class   <= class_t'(pick(NUM_CLASSES));
        ev_oq[p].poison_drop            <= chance(40);
        ev_oq[p].poison_class           <= class_t'(pick(NUM_CLASSES));
        ev_oq[p].ecc_corrected          <= chance(40);
        ev_egress[p].tx_cell            <= chance(70);
        ev_egress[p].tx_class           <= class_t'(pick(NUM_CLASSES));
        ev_egress[p].poison_drop        <= chance(30);
        ev_egress[p].credit_err         <= chance(30);
      end
    end
  endtask

  // Clock, cycle count and the model. An event is counted when it is
  // presented in a cycle outside register reset.
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (csr_rst_n) begin
      count_events();
    end else begin
      clear_model();
    end
    drive_events();
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", run_name, cycle);
      $finish;
    end
  end

  // Stimulus changes just after a rising edge and outputs are sampled at the
  // falling edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // The bench drives csr_next_rst_n, the input of the reset register, and
  // csr_rst_n follows it a cycle later, as in the switch top
  always @(posedge clk) begin
    csr_rst_n <= csr_next_rst_n;
  end

  // One APB read, setup then access until pready
  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                          output logic error);
    int unsigned waited;
    paddr   = address;
    pwrite  = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    waited  = 0;
    forever begin
      @(negedge clk);
      if (pready || waited == APB_WAIT_MAX) break;
      waited++;
      step();
    end
    if (!pready) begin
      fail($sformatf("read of 0x%04h got no pready in %0d cycles", address, APB_WAIT_MAX));
    end
    data  = prdata;
    error = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_counter(input logic [APB_ADDR_W-1:0] address,
                               input longint unsigned expected, input string what);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic                  error;
    apb_read(address, low, error);
    if (error) begin
      fail($sformatf("%s: low word read at 0x%04h ended with pslverr", what, address));
    end
    apb_read(address + 16'h4, high, error);
    if (error) begin
      fail($sformatf("%s: high word read at 0x%04h ended with pslverr", what, address + 16'h4));
    end
    if ({high[15:0], low} != expected[47:0]) begin
      fail($sformatf("%s reads %0d, expected %0d", what, {high[15:0], low}, expected));
    end
    checked_reads++;
    if (expected != 0) begin
      nonzero_reads++;
    end
  endtask

  task automatic check_all_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int k = 0; k < KINDS; k++) begin
          check_counter(CLASS_COUNTER_BASE + APB_ADDR_W'(8 * (64 * p + 8 * c + k)),
                        class_count[p][c][k], $sformatf("port %0d class %0d counter %0d", p, c, k));
        end
      end
      for (int k = 0; k < KINDS; k++) begin
        check_counter(PORT_COUNTER_BASE + APB_ADDR_W'(8 * (8 * p + k)), port_count[p][k], $sformatf(
                      "port %0d counter %0d", p, k));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("name=%s", run_name)) run_name = "csr_short_reset";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = run_name;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    rng            = seed_from_name(seed_name);
    cycle          = 0;
    errors         = 0;
    checked_reads  = 0;
    nonzero_reads  = 0;
    events_on      = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    core_rst_n     = 1'b0;
    csr_next_rst_n = 1'b0;
    clear_model();
    wait_cycles(POWER_UP_RESET_CYCLES - 1);
    csr_next_rst_n = 1'b1;
    step();
    core_rst_n = 1'b1;
    wait_cycles(4);

    for (int unsigned round = 0; round < rounds; round++) begin
      // Traffic long enough for every word to be flushed, then a reset of one
      // cycle with the events held off on either side of it
      events_on = 1'b1;
      wait_cycles(WORDS + pick(4 * WORDS));
      events_on = 1'b0;
      wait_cycles(QUIET_CYCLES - 1);
      csr_next_rst_n = 1'b0;
      step();
      csr_next_rst_n = 1'b1;
      step();
      wait_cycles(QUIET_CYCLES);

      // Some rounds read right after the reset, the others after new traffic
      if (chance(50)) begin
        events_on = 1'b1;
        wait_cycles(1 + pick(2 * WORDS));
        events_on = 1'b0;
        wait_cycles(QUIET_CYCLES);
      end
      check_all_counters();
    end

    if (nonzero_reads == 0) begin
      fail("no counter was read with a nonzero expected value");
    end
    $display("%s: %0d rounds, %0d counters checked, %0d nonzero", run_name, rounds, checked_reads,
             nonzero_reads);
    if (errors == 0) begin
      $display("PASS %s", run_name);
    end else begin
      $display("FAIL %s: %0d errors", run_name, errors);
    end
    $finish;
  end

endmodule
