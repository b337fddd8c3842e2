// Unit bench of mcq_csr. +test= picks regs, port_up, irq, counters, reset, flush,
// ecc_log, port_up_resets or all.
//
// One monitor keeps a cycle model of the registers, interrupts, port_up and
// event counts, written from the specification, and checks every cycle's
// outputs and every completed transfer against it. The test programs only
// drive APB, resets and events.
module mcq_csr_tb;
  import mcq_pkg::*;
  import mcq_csr_tb_pkg::*;
  import mcq_unit_random_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WORDS = (NUM_CLASSES + 1) * NUM_PORTS;
  localparam int unsigned QUIET_CYCLES = 2 * WORDS + 16;

  // A register reset of PRESET_LOW cycles or more counts as PRESET_LOW low
  // cycles of port_up up to cycle 5 after preset_n rises at the pins.
  // csr_rst_n trails the pin by PIN_RESET_LATENCY cycles.
  localparam int unsigned PRESET_LOW = 64;
  localparam int unsigned PIN_RESET_LATENCY = 3;
  localparam int unsigned PRESET_LOW_LAST = 5 - PIN_RESET_LATENCY;

  // Backdoor into the counter RAM, used only to start counters near a
  // carry into the high word. Word g * NUM_PORTS + p holds the eight
  // counters of port p and class g (g = 8 for the port counters), kind k at
  // bits [48k+47:48k].
  `define MCQ_CSR_TB_RAM dut.u_counters.u_ram.g_model.memory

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

  // Flush answers: bit q of buffer_done[i] from input buffer i, oq_done[q]
  port_mask_t                         buffer_done          [NUM_PORTS];
  port_mask_t                         oq_done;

  port_mask_t                         seen_request         [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flush
    assign flush[p].buffer_done = buffer_done[p];
    assign flush[p].oq_done     = oq_done[p];
    assign seen_request[p]      = flush[p].request;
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

  // Bench state
  string                              test_name;
  string                              run_name;
  string                              seed_name;
  longint unsigned                    rng_main;
  longint unsigned                    rng_events;
  longint unsigned                    rng_flush;
  longint unsigned                    cycle;
  int unsigned                        errors;
  bit                                 monitor_on;

  // Event stimulus
  bit                                 events_on;
  bit                                 injecting;
  int unsigned                        inject_port;
  buffer_events_t                     inject_buffer;
  oq_events_t                         inject_oq;
  bit                                 event_storm;
  int unsigned                        event_percent;

  // Model
  logic              [          31:0] model_reg            [int unsigned];
  logic              [IRQ_CAUSES-1:0] model_status;
  logic              [IRQ_CAUSES-1:0] prev_status;
  logic                               model_irq;
  logic                               model_overcommit;
  logic                               prev_overcommit;
  logic              [ NUM_PORTS-1:0] model_up;
  logic              [ NUM_PORTS-1:0] model_up_next;
  logic              [ NUM_PORTS-1:0] prev_up;
  // Low cycles of port_up up to this one, known once it has fallen or after a
  // long register reset
  int unsigned                        model_low            [NUM_PORTS];
  logic              [ NUM_PORTS-1:0] model_low_known;
  int unsigned                        model_reset_run;
  bit                                 model_preset_low_due;
  longint unsigned                    model_preset_low_cycle;
  port_state_e                        model_state          [NUM_PORTS];
  int unsigned                        model_drain          [NUM_PORTS];
  logic              [ NUM_PORTS-1:0] model_request;
  logic              [ NUM_PORTS-1:0] model_disabled;
  logic              [ NUM_PORTS-1:0] prev_disabled;
  logic              [ NUM_PORTS-1:0] done_all_q;
  logic              [ NUM_PORTS-1:0] done_any_q;

  // Error logs, in the cycle and in the one before
  ecc_log_t                           model_log            [ECC_LOG_COUNT];
  ecc_log_t                           prev_log             [ECC_LOG_COUNT];
  admission_events_t [ NUM_PORTS-1:0] held_admission;
  buffer_events_t    [ NUM_PORTS-1:0] held_buffer;
  oq_events_t        [ NUM_PORTS-1:0] held_oq;
  egress_events_t    [ NUM_PORTS-1:0] held_egress;
  longint unsigned                    class_count          [NUM_PORTS]    [8] [8];
  longint unsigned                    port_count           [NUM_PORTS]    [8];

  // Transfer and holding register tracking
  bit                                 xfer_open;
  longint unsigned                    xfer_lower;
  longint unsigned                    hold_lower;
  longint unsigned                    hold_upper;
  logic              [          31:0] hold_low;

  // Longest transfer, first psel cycle to completion cycle
  longint unsigned                    xfer_start;
  longint unsigned                    longest_register;
  longint unsigned                    longest_counter_low;
  longint unsigned                    longest_counter_high;

  // Coverage of the stimulus, checked at the end
  int unsigned                        seen_port_rise;
  int unsigned                        seen_early_enable;
  int unsigned                        seen_irq_rise;
  int unsigned                        seen_config_error;
  int unsigned                        seen_set_and_clear;
  int unsigned                        seen_counter_reads;
  int unsigned                        seen_wide_reads;
  int unsigned                        seen_pending_reset;
  int unsigned                        seen_flushes;
  int unsigned                        seen_reenable_in_flush;
  int unsigned                        seen_reset_in_flush;
  int unsigned                        seen_log_fills;
  int unsigned                        seen_log_overflows;
  int unsigned                        seen_log_clear_with_error;
  int unsigned                        seen_rise_checks;

  // Flush responders: delay before each unit answers, and whether the input
  // buffers answer at once as the top ties them today
  int unsigned                        answer_delay         [NUM_PORTS]    [NUM_PORTS + 1];
  bit                                 buffers_tied;
  bit                                 oq_tied;

  // Falls and rises of port_up, and the last transfer completion
  longint unsigned                    fall_cycle           [NUM_PORTS];
  longint unsigned                    rise_cycle           [NUM_PORTS];
  longint unsigned                    completion_cycle;
  logic              [ NUM_PORTS-1:0] seen_up;

  // Reporting
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(next_random(rng_main) % longint'(range));
  endfunction

  function automatic bit chance(ref longint unsigned state, int unsigned percent);
    return (next_random(state) % 100) < 64'(percent);
  endfunction

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", run_name, cycle);
      $fatal(1);
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // The bench drives csr_next_rst_n, the input of the reset register, and
  // csr_rst_n follows it a cycle later, as in the switch top
  always @(posedge clk) begin
    csr_rst_n <= csr_next_rst_n;
  end

  // Register reset of length cycles from the next cycle on, with the core
  // reset over the same cycles if asked. Returns in the first cycle after it.
  task automatic register_reset(int unsigned length, bit with_core = 1'b0);
    csr_next_rst_n = 1'b0;
    step();
    if (with_core) core_rst_n = 1'b0;
    repeat (length - 1) step();
    csr_next_rst_n = 1'b1;
    step();
    if (with_core) core_rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Model helpers

  function automatic void model_reset();
    int unsigned list[$];
    rw_addresses(list);
    model_reg.delete();
    foreach (list[i]) begin
      model_reg[list[i]] = decode(list[i]).reset;
    end
  endfunction

  function automatic logic [31:0] reg_of(int unsigned addr);
    return model_reg[addr];
  endfunction

  function automatic logic model_overcommit_now();
    int unsigned sum;
    logic [31:0] class_enable;
    sum          = 0;
    class_enable = reg_of(ADDR_CLASS_ENABLE);
    for (int unsigned c = 0; c < 8; c++) begin
      if (class_enable[c] && reg_of(CLASS_BASE + CLASS_STRIDE * c) [0]) begin
        sum += reg_of(CLASS_BASE + CLASS_STRIDE * c + 'h0C) & 'h7FF;
      end
    end
    return sum > RESERVE_LIMIT;
  endfunction

  function automatic longint unsigned model_count(reg_info_t info);
    if (info.class_counter) begin
      return class_count[info.port_number][info.class_number][info.counter_kind] & COUNTER_MASK;
    end
    return port_count[info.port_number][info.counter_kind] & COUNTER_MASK;
  endfunction

  function automatic void clear_counts();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 8; k++) begin
        port_count[p][k] = 0;
        for (int c = 0; c < 8; c++) begin
          class_count[p][c][k] = 0;
        end
      end
    end
  endfunction

  function automatic void count_events();
    for (int p = 0; p < NUM_PORTS; p++) begin
      class_count[p][ev_admission[p].rx_class][0] += ev_admission[p].rx_cell;
      class_count[p][ev_egress[p].tx_class][1] += ev_egress[p].tx_cell;
      class_count[p][ev_admission[p].drop_class][2] += ev_admission[p].congestion_drop;
      class_count[p][ev_ingress[p].nodest_class][3] += ev_ingress[p].nodest_drop;
      class_count[p][ev_buffer[p].quarantine_class][4] += ev_buffer[p].quarantine_drop;
      class_count[p][ev_oq[p].poison_class][6] += ev_oq[p].poison_drop;
      class_count[p][ev_buffer[p].flush_class][5] += ev_buffer[p].flush_count;
      class_count[p][ev_egress[p].tx_class][5] += ev_egress[p].flush_drop;
      for (int c = 0; c < 8; c++) begin
        class_count[p][c][5] += ev_oq[p].flush_drop[c];
      end
      port_count[p][0] += ev_ingress[p].crc_err;
      port_count[p][1] += ev_ingress[p].framing_err;
      port_count[p][2] += ev_ingress[p].class_err;
      port_count[p][3] += ev_admission[p].protocol_err;
      port_count[p][4] += ev_ingress[p].disabled_drop;
      port_count[p][5] += ev_egress[p].credit_err;
      port_count[p][6] += ev_egress[p].poison_drop;
      port_count[p][7] += 64'(ev_buffer[p].ecc_corrected) + 64'(ev_buffer[p].ptr_corrected) +
          64'(ev_oq[p].ecc_corrected);
    end
  endfunction

  function automatic logic [IRQ_CAUSES-1:0] held_causes();
    logic [IRQ_CAUSES-1:0] causes;
    causes = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      causes[0] |= held_admission[p].protocol_err;
      causes[1] |= held_egress[p].credit_err;
      causes[3] |= held_buffer[p].ecc_uncorrected | held_buffer[p].ptr_uncorrected |
          held_oq[p].ecc_uncorrected;
      causes[4] |= held_buffer[p].ecc_corrected | held_buffer[p].ptr_corrected |
          held_oq[p].ecc_corrected;
    end
    return causes;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  // Error of log n at port p among the registered events, and its location
  function automatic logic log_error(int unsigned n, int unsigned p);
    unique case (n)
      0: return held_buffer[p].ecc_corrected && !held_buffer[p].ecc_uncorrected;
      1: return held_buffer[p].ecc_uncorrected;
      2: return held_buffer[p].ptr_corrected && !held_buffer[p].ptr_uncorrected;
      3: return held_buffer[p].ptr_uncorrected;
      4: return held_oq[p].ecc_corrected && !held_oq[p].ecc_uncorrected;
      default: return held_oq[p].ecc_uncorrected;
    endcase
  endfunction

  function automatic ecc_where_t log_where(int unsigned n, int unsigned p);
    if (n < 2) return held_buffer[p].ecc_where;
    if (n < 4) return held_buffer[p].ptr_where;
    return held_oq[p].ecc_where;
  endfunction

  // Every configuration output against the model
  function automatic void check_cfg();
    logic [31:0] value;
    value = reg_of(ADDR_CLASS_ENABLE);
    if (cfg.glb.class_enable !== value[7:0]) fail("cfg.glb.class_enable");
    value = reg_of(ADDR_SCHED_CTRL);
    if (cfg.glb.starter_qps !== value[0]) fail("cfg.glb.starter_qps");
    if (cfg.glb.iter_budget !== value[6:4]) fail("cfg.glb.iter_budget");
    if (cfg.glb.mcast_weight !== value[15:8]) fail("cfg.glb.mcast_weight");
    value = reg_of(ADDR_PORT_UP_MIN);
    if (cfg.glb.port_up_min !== value[15:0]) fail("cfg.glb.port_up_min");
    for (int unsigned c = 0; c < 8; c++) begin
      int unsigned base;
      base  = CLASS_BASE + CLASS_STRIDE * c;
      value = reg_of(base);
      if (cfg.cls[c].lossless !== value[0]) fail($sformatf("cfg.cls[%0d].lossless", c));
      if (cfg.cls[c].strict !== value[1]) fail($sformatf("cfg.cls[%0d].strict", c));
      if (cfg.cls[c].level !== value[6:4]) fail($sformatf("cfg.cls[%0d].level", c));
      value = reg_of(base + 'h04);
      if (cfg.cls[c].quantum !== value[15:0]) fail($sformatf("cfg.cls[%0d].quantum", c));
      value = reg_of(base + 'h08);
      if (cfg.cls[c].alpha_exp !== value[3:0]) fail($sformatf("cfg.cls[%0d].alpha_exp", c));
      if (cfg.cls[c].beta_exp !== value[7:4]) fail($sformatf("cfg.cls[%0d].beta_exp", c));
      value = reg_of(base + 'h0C);
      if (cfg.cls[c].ll_credits !== value[10:0]) fail($sformatf("cfg.cls[%0d].ll_credits", c));
      value = reg_of(base + 'h10);
      if (cfg.cls[c].oq_limit !== value[8:0]) fail($sformatf("cfg.cls[%0d].oq_limit", c));
      value = reg_of(base + 'h14);
      if (cfg.cls[c].tx_credits !== value[15:0]) fail($sformatf("cfg.cls[%0d].tx_credits", c));
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int unsigned base;
      base  = PORT_BASE + PORT_STRIDE * p;
      value = reg_of(base);
      if (cfg.port[p].enable !== value[0]) fail($sformatf("cfg.port[%0d].enable", p));
      value = reg_of(base + 'h04);
      if (cfg.port[p].rate_inc !== value[16:0]) fail($sformatf("cfg.port[%0d].rate_inc", p));
      value = reg_of(base + 'h08);
      if (cfg.port[p].class_map !== value[23:0]) fail($sformatf("cfg.port[%0d].class_map", p));
    end
  endfunction

  // A value read while events arrive lies between the count before the
  // transfer started and the count at its completion.
  function automatic bit in_window(longint unsigned value, longint unsigned lower,
                                   longint unsigned upper);
    return ((value - lower) & COUNTER_MASK) <= ((upper - lower) & COUNTER_MASK);
  endfunction

  function automatic void check_completion(logic [31:0] addr_word);
    reg_info_t              info;
    logic            [31:0] expected;
    longint unsigned        upper;
    longint unsigned        value;
    info = decode(addr_word);
    if (pslverr !== (info.kind == REG_UNMAPPED)) begin
      fail($sformatf("pslverr %0b at 0x%04h", pslverr, addr_word));
    end
    if (pwrite) begin
      return;
    end
    expected = '0;
    unique case (info.kind)
      REG_UNMAPPED: expected = '0;
      REG_RW: expected = reg_of(addr_word & 'hFFFC);
      REG_CONSTANT: expected = info.reset;
      REG_IRQ_STATUS: expected = 32'(prev_status);
      REG_CONFIG_STATUS: expected = 32'(prev_overcommit);
      REG_PORT_STATUS: begin
        expected = {
          29'b0,
          prev_disabled[info.port_number],
          reg_of(PORT_BASE + PORT_STRIDE * info.port_number) [0],
          prev_up[info.port_number]
        };
      end
      REG_ECC_LOG_STATUS: begin
        expected = {
          19'b0,
          5'(prev_log[info.log_number].port_number),
          6'b0,
          prev_log[info.log_number].overflow,
          prev_log[info.log_number].valid
        };
      end
      REG_ECC_LOG_LOCATION: expected = prev_log[info.log_number].location;
      REG_COUNTER_LOW: begin
        seen_counter_reads++;
        upper = model_count(info);
        if (upper != xfer_lower) seen_wide_reads++;
        if (64'(prdata - 32'(xfer_lower)) > ((upper - xfer_lower) & COUNTER_MASK)) begin
          fail($sformatf(
               "counter 0x%04h low word 0x%08h outside [0x%012h, 0x%012h]",
               addr_word,
               prdata,
               xfer_lower,
               upper
               ));
        end
        hold_lower = xfer_lower;
        hold_upper = upper;
        hold_low   = prdata;
        return;
      end
      REG_COUNTER_HIGH: begin
        value = {16'h0, prdata[15:0], hold_low};
        if (prdata[31:16] != 0 || !in_window(value, hold_lower, hold_upper)) begin
          fail($sformatf(
               "counter 0x%04h high word 0x%08h, low word read gave 0x%08h in [0x%012h, 0x%012h]",
               addr_word,
               prdata,
               hold_low,
               hold_lower,
               hold_upper
               ));
        end
        return;
      end
      default: ;
    endcase
    if (prdata !== expected) begin
      fail($sformatf("read 0x%04h returned 0x%08h, expected 0x%08h", addr_word, prdata, expected));
    end
  endfunction

  // Low time of port_up, through both resets, from the values of the next
  // cycle in model_up and those of this cycle in prev_up
  function automatic void count_low_time();
    bit preset_low;
    preset_low = model_preset_low_due && (cycle + 1 == model_preset_low_cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (model_up[p]) begin
        model_low[p] = 0;
      end else if (preset_low) begin
        model_low[p]       = PRESET_LOW;
        model_low_known[p] = 1'b1;
      end else begin
        if (prev_up[p]) model_low_known[p] = 1'b1;
        if (model_low[p] != '1) model_low[p]++;
      end
    end
    if (preset_low) model_preset_low_due = 1'b0;
  endfunction

  // Length of the register reset up to this cycle
  function automatic void count_reset_run();
    if (!csr_rst_n) begin
      if (model_reset_run < PRESET_LOW) model_reset_run++;
    end else begin
      if (model_reset_run >= PRESET_LOW) begin
        model_preset_low_due   = 1'b1;
        model_preset_low_cycle = cycle + PRESET_LOW_LAST;
      end
      model_reset_run = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor, at the falling edge, when every input and output of the cycle is settled

  initial
    forever begin
      logic                       completing;
      logic      [          31:0] addr_word;
      logic      [IRQ_CAUSES-1:0] set;
      logic      [IRQ_CAUSES-1:0] clear;
      logic                       overcommit_now;
      logic      [          15:0] up_min;
      reg_info_t                  info;

      @(negedge clk);
      completing = psel && penable && pready;
      addr_word  = 32'(paddr) & 32'hFFFC;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cfg.port_up[p] && !seen_up[p]) rise_cycle[p] = cycle;
        if (!cfg.port_up[p] && seen_up[p]) fall_cycle[p] = cycle;
      end
      seen_up = cfg.port_up;

      // Nothing is checked before the first register reset has been applied
      begin
        // Transfer start
        if (psel && csr_rst_n && !xfer_open) begin
          xfer_open = 1'b1;
          xfer_start = cycle;
          info = decode(addr_word);
          xfer_lower = (info.kind == REG_COUNTER_LOW) ? model_count(info) : 0;
        end

        // Events of this cycle
        if (!csr_rst_n) begin
          clear_counts();
          xfer_lower = 0;
        end else begin
          count_events();
        end

        // Outputs of this cycle
        if (monitor_on) begin
          check_cfg();
          if (cfg.port_up !== model_up) begin
            fail($sformatf("port_up 0x%0h, expected 0x%0h", cfg.port_up, model_up));
          end
          if (cfg.port_up_next !== model_up_next) begin
            fail($sformatf("port_up_next 0x%0h, expected 0x%0h", cfg.port_up_next, model_up_next));
          end
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (seen_request[p] !== model_request) begin
              fail($sformatf("flush request 0x%0h at port %0d, expected 0x%0h", seen_request[p], p,
                             model_request));
            end
          end
          if (irq !== model_irq) begin
            fail($sformatf("irq %0b, expected %0b", irq, model_irq));
          end
          if (!csr_rst_n && pready) begin
            fail("pready during register reset");
          end
          if (completing) begin
            check_completion(addr_word);
          end
        end
        if (completing) begin
          longint unsigned length;
          completion_cycle = cycle;
          length = cycle - xfer_start + 1;
          info   = decode(addr_word);
          if (info.kind == REG_COUNTER_LOW && !pwrite) begin
            if (length > longest_counter_low) longest_counter_low = length;
          end else if (info.kind == REG_COUNTER_HIGH && !pwrite) begin
            if (length > longest_counter_high) longest_counter_high = length;
          end else if (length > longest_register) begin
            longest_register = length;
          end
          xfer_open = 1'b0;
        end

        // Next cycle
        count_reset_run();
        prev_status     = model_status;
        prev_overcommit = model_overcommit;
        prev_up         = model_up;
        prev_disabled   = model_disabled;
        prev_log        = model_log;
        if (!csr_rst_n) begin
          model_status     = '0;
          model_irq        = 1'b0;
          model_overcommit = 1'b0;
          // port_up trails the state by a cycle and only the core reset clears it
          model_up         = core_rst_n ? model_up_next : '0;
          model_up_next    = '0;
          model_request    = '0;
          model_disabled   = '0;
          done_all_q       = '0;
          done_any_q       = '0;
          foreach (model_state[p]) model_state[p] = PORT_DRAIN;
          foreach (model_drain[p]) model_drain[p] = 0;
          foreach (model_log[n]) model_log[n] = '{valid: 0, overflow: 0, port_number: 0, location: 0};
          model_reset();
          hold_lower = 0;
          hold_upper = 0;
          hold_low   = 0;
          count_low_time();
        end else begin
          // Interrupts
          overcommit_now = model_overcommit_now();
          set            = held_causes();
          set[2]         = overcommit_now && !model_overcommit;
          clear          = '0;
          if (completing && pwrite && addr_word == ADDR_IRQ_STATUS) begin
            clear = IRQ_CAUSES'(pwdata & strobe_mask(pstrb));
          end
          if (|(set & clear & model_status)) seen_set_and_clear++;
          if (set[2]) seen_config_error++;
          if (!model_irq && |(model_status & reg_of(ADDR_IRQ_ENABLE) [IRQ_CAUSES-1:0])) begin
            seen_irq_rise++;
          end
          model_irq        = |(model_status & reg_of(ADDR_IRQ_ENABLE) [IRQ_CAUSES-1:0]);
          model_status     = (model_status & ~clear) | set;
          model_overcommit = overcommit_now;

          // Port state
          model_up = core_rst_n ? model_up_next : '0;
          up_min = reg_of(ADDR_PORT_UP_MIN) [15:0];
          for (int p = 0; p < NUM_PORTS; p++) begin
            logic may_run;
            logic rise;
            may_run = reg_of(PORT_BASE + PORT_STRIDE * p) [0] && core_rst_n;

            // port_up follows the state a cycle later, so the decision
            // counts the next cycle as low too
            rise = (model_state[p] == PORT_DOWN) && may_run && (model_low[p] + 1 >= up_min);
            if (monitor_on && model_state[p] == PORT_DOWN && may_run && !model_low_known[p]) begin
              fail($sformatf("port %0d may rise before its low time is defined", p));
            end

            // Disable sequence
            if (!core_rst_n) begin
              if (model_state[p] inside {PORT_DRAIN, PORT_FLUSH, PORT_RELEASE}) begin
                seen_reset_in_flush++;
              end
              model_state[p] = PORT_DOWN;
            end else begin
              unique case (model_state[p])
                PORT_DOWN: if (rise) model_state[p] = PORT_UP;
                PORT_UP: begin
                  if (!may_run) begin
                    model_state[p] = PORT_DRAIN;
                    model_drain[p] = 0;
                  end
                end
                PORT_DRAIN: begin
                  model_drain[p]++;
                  if (model_drain[p] == FLUSH_DRAIN_CYCLES + 1) model_state[p] = PORT_FLUSH;
                end
                PORT_FLUSH: begin
                  if (done_all_q[p]) begin
                    model_state[p] = PORT_RELEASE;
                    seen_flushes++;
                  end
                end
                PORT_RELEASE: if (!done_any_q[p]) model_state[p] = PORT_DOWN;
                default: ;
              endcase
            end
            if (model_state[p] == PORT_UP && !model_up_next[p]) seen_port_rise++;
            model_up_next[p]  = (model_state[p] == PORT_UP);
            model_request[p]  = (model_state[p] == PORT_FLUSH);
            model_disabled[p] = (model_state[p] == PORT_DOWN);
          end

          // Registered answers of the units
          for (int q = 0; q < NUM_PORTS; q++) begin
            done_all_q[q] = oq_done[q];
            done_any_q[q] = oq_done[q];
            for (int i = 0; i < NUM_PORTS; i++) begin
              done_all_q[q] &= buffer_done[i][q];
              done_any_q[q] |= buffer_done[i][q];
            end
          end

          // Error logs, from the events registered in the cycle before
          for (int n = 0; n < ECC_LOG_COUNT; n++) begin
            int unsigned hits;
            int unsigned first;
            logic        log_clear;
            hits  = 0;
            first = 0;
            for (int p = NUM_PORTS - 1; p >= 0; p--) begin
              if (log_error(n, p)) begin
                hits++;
                first = p;
              end
            end
            log_clear = completing && pwrite && (decode(addr_word).kind == REG_ECC_LOG_STATUS) &&
                (decode(addr_word).log_number == n) && pstrb[0] && pwdata[0];
            if (log_clear && hits != 0) seen_log_clear_with_error++;
            if (!model_log[n].valid || log_clear) begin
              if (hits != 0) seen_log_fills++;
              if (hits > 1) seen_log_overflows++;
              model_log[n].valid       = (hits != 0);
              model_log[n].overflow    = (hits > 1);
              model_log[n].port_number = (hits != 0) ? first : 0;
              model_log[n].location    = (hits != 0) ? location_word(log_where(n, first)) : '0;
            end else if (hits != 0) begin
              if (!model_log[n].overflow) seen_log_overflows++;
              model_log[n].overflow = 1'b1;
            end
          end

          // Register write, seen by the units from the next cycle
          if (completing && pwrite) begin
            info = decode(addr_word);
            if (info.kind == REG_RW) begin
              logic [31:0] mask;
              mask = info.mask & strobe_mask(pstrb);
              model_reg[addr_word] = (model_reg[addr_word] & ~mask) | (pwdata & mask);
            end
          end
          count_low_time();
        end
      end

      if (!csr_rst_n) begin
        monitor_on = 1'b1;
      end

      // Events registered for the interrupt causes
      if (csr_rst_n) begin
        held_admission = ev_admission;
        held_buffer    = ev_buffer;
        held_oq        = ev_oq;
        held_egress    = ev_egress;
      end else begin
        held_admission = '0;
        held_buffer    = '0;
        held_oq        = '0;
        held_egress    = '0;
      end
    end

  // ---------------------------------------------------------------------------
  // Event driver

  function automatic logic event_bit();
    return event_storm || chance(rng_events, event_percent);
  endfunction

  function automatic class_t event_class();
    return class_t'(next_random(rng_events));
  endfunction

  function automatic ecc_where_t event_where();
    return ecc_where_t'(next_random(rng_events));
  endfunction

  // Input buffer flush counts: the largest in a storm, else often one cell
  function automatic flush_count_t event_count();
    if (event_storm) return '1;
    if (!event_bit()) return '0;
    if (next_random(rng_events) % 2 == 0) return flush_count_t'(1);
    return flush_count_t'(1 + next_random(rng_events) % ((1 << FLUSH_COUNT_W) - 1));
  endfunction

  function automatic class_mask_t event_classes();
    class_mask_t mask;
    for (int c = 0; c < 8; c++) mask[c] = event_bit();
    return mask;
  endfunction

  always begin
    step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (events_on) begin
        ev_ingress[p] = '{
            crc_err: event_bit(),
            framing_err: event_bit(),
            class_err: event_bit(),
            disabled_drop: event_bit(),
            nodest_drop: event_bit(),
            nodest_class: event_class()
        };
        ev_admission[p] = '{
            rx_cell: event_bit(),
            rx_class: event_class(),
            congestion_drop: event_bit(),
            protocol_err: event_bit(),
            quarantine_drop: event_bit(),
            drop_class: event_class()
        };
        ev_buffer[p] = '{
            ecc_corrected: event_bit(),
            ecc_uncorrected: event_bit(),
            ptr_corrected: event_bit(),
            ptr_uncorrected: event_bit(),
            ecc_where: event_where(),
            ptr_where: event_where(),
            flush_count: event_count(),
            flush_class: event_class(),
            quarantine_drop: event_bit(),
            quarantine_class: event_class()
        };
        ev_oq[p] = '{
            poison_drop: event_bit(),
            poison_class: event_class(),
            ecc_corrected: event_bit(),
            ecc_uncorrected: event_bit(),
            ecc_where: event_where(),
            flush_drop: event_classes()
        };
        ev_egress[p] = '{
            tx_cell: event_bit(),
            tx_class: event_class(),
            poison_drop: event_bit(),
            credit_err: event_bit(),
            flush_drop: event_bit()
        };
      end else begin
        ev_ingress[p]   = '0;
        ev_admission[p] = '0;
        ev_buffer[p]    = (injecting && inject_port == p) ? inject_buffer : '0;
        ev_oq[p]        = (injecting && inject_port == p) ? inject_oq : '0;
        ev_egress[p]    = '0;
      end
    end
    injecting = 1'b0;
  end

  // Flush responders. Each unit answers a request after its own delay and
  // lowers its done after the request falls. A core reset clears them all.
  function automatic int unsigned answer_time();
    unique case (int'(next_random(rng_flush) % 8))
      0, 1, 2: return 0;
      3, 4: return 1 + int'(next_random(rng_flush) % 4);
      5, 6: return 5 + int'(next_random(rng_flush) % 40);
      default: return 50 + int'(next_random(rng_flush) % 300);
    endcase
  endfunction

  initial begin
    oq_done = '0;
    foreach (buffer_done[i]) buffer_done[i] = '0;
    foreach (answer_delay[q, u]) answer_delay[q][u] = 0;
  end

  always begin
    step();
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int u = 0; u <= NUM_PORTS; u++) begin
        logic done;
        logic request;
        done    = (u < NUM_PORTS) ? buffer_done[u][q] : oq_done[q];
        request = seen_request[0][q];
        if (!core_rst_n) begin
          done = 1'b0;
          answer_delay[q][u] = answer_time();
        end else if (u < NUM_PORTS ? buffers_tied : oq_tied) begin
          done = request;
        end else if (request && !done) begin
          if (answer_delay[q][u] == 0) done = 1'b1;
          else answer_delay[q][u]--;
        end else if (!request && done && (next_random(rng_flush) % 4 != 0)) begin
          done = 1'b0;
          answer_delay[q][u] = answer_time();
        end
        if (u < NUM_PORTS) buffer_done[u][q] = done;
        else oq_done[q] = done;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master with random idle cycles between transfers

  int unsigned gap_percent_zero = 60;

  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    int unsigned gap;
    gap = (pick(100) < gap_percent_zero) ? 0 : (pick(4) == 0) ? 3 + pick(8) : 1 + pick(2);
    repeat (gap) step();
    paddr   = APB_ADDR_W'(addr);
    pwrite  = write;
    pwdata  = write ? data : 32'(next_random(rng_main));
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'(pick(8));
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
      step();
    end
    rdata = prdata;
    error = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(int unsigned addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, strobe, rdata, error);
  endtask

  task automatic read_reg(int unsigned addr, output logic [31:0] rdata);
    logic error;
    apb(1'b0, addr, '0, '0, rdata, error);
  endtask

  task automatic read_counter(int unsigned addr);
    logic [31:0] rdata;
    read_reg(addr, rdata);
    read_reg(addr + 4, rdata);
  endtask

  task automatic read_all_counters();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < 8; c++) begin
        for (int unsigned k = 0; k < 8; k++) begin
          read_counter(class_counter_addr(p, c, k));
        end
      end
      for (int unsigned k = 0; k < 8; k++) begin
        read_counter(port_counter_addr(p, k));
      end
    end
  endtask

  function automatic int unsigned random_counter_addr();
    int unsigned p;
    p = pick(NUM_PORTS);
    return (pick(4) == 0) ? port_counter_addr(p, pick(8)) : class_counter_addr(p, pick(8), pick(8));
  endfunction

  task automatic reset_all();
    register_reset(PRESET_LOW, 1'b1);
    step();
  endtask

  task automatic quiet();
    events_on   = 1'b0;
    event_storm = 1'b0;
    repeat (QUIET_CYCLES) step();
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_regs();
    int unsigned list[$];
    logic [31:0] rdata;
    int unsigned addr;
    reset_all();

    // Reset values and the whole map
    for (addr = 0; addr < 'h10000; addr += 4) begin
      read_reg(addr, rdata);
    end

    // Random writes with strobes, read back
    rw_addresses(list);
    repeat (4000) begin
      unique case (pick(
          10
      ))
        0: addr = pick('h4000) & 'hFFFC;
        1: addr = 'h4000 + (pick('hC000) & 'hFFFC);
        2: addr = ADDR_IRQ_STATUS;
        default: addr = list[pick(list.size())];
      endcase
      write_reg(addr, 32'(next_random(rng_main)), 4'(pick(16)));
      if (pick(2) == 0) read_reg(addr, rdata);
    end

    // Writes to every unmapped, reserved and read-only word of the register pages
    for (addr = 0; addr < 'h4000; addr += 4) begin
      reg_info_t info;
      info = decode(addr);
      if (info.kind != REG_RW && info.kind != REG_IRQ_STATUS) begin
        write_reg(addr, 32'hFFFF_FFFF, 4'hF);
      end
    end
    for (addr = 0; addr < 'h1000; addr += 4) begin
      read_reg(addr, rdata);
    end
  endtask

  task automatic test_port_up();
    logic [31:0] rdata;
    int unsigned up_min;
    int unsigned p;
    reset_all();
    up_min = 8 + pick(24);
    write_reg(ADDR_PORT_UP_MIN, up_min);
    repeat (1500) begin
      p = pick(NUM_PORTS);
      unique case (pick(
          12
      ))
        0, 1, 2: write_reg(PORT_BASE + PORT_STRIDE * p, pick(2));
        3: begin
          up_min = (pick(4) == 0) ? pick(3) : 4 + pick(40);
          write_reg(ADDR_PORT_UP_MIN, up_min);
        end
        4: begin
          core_rst_n = 1'b0;
          repeat (1 + pick(2 * up_min + 2)) step();
          core_rst_n = 1'b1;
        end
        5: begin
          // Re-enable before the minimum has passed
          write_reg(PORT_BASE + PORT_STRIDE * p, 0);
          if (up_min > 0) repeat (pick(up_min)) step();
          write_reg(PORT_BASE + PORT_STRIDE * p, 1);
          seen_early_enable++;
        end
        6: read_reg(PORT_BASE + PORT_STRIDE * p + 'h0C, rdata);
        7: begin
          // Core reset while ports are enabled and up
          for (int q = 0; q < NUM_PORTS; q++) write_reg(PORT_BASE + PORT_STRIDE * q, 1);
          repeat (up_min + 4) step();
          core_rst_n = 1'b0;
          repeat (1 + pick(up_min + 2)) step();
          core_rst_n = 1'b1;
          read_reg(PORT_BASE + PORT_STRIDE * p + 'h0C, rdata);
        end
        default: repeat (pick(2 * up_min + 2)) step();
      endcase
    end
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    reset_all();
    events_on     = 1'b1;
    event_percent = 1;
    repeat (3000) begin
      unique case (pick(
          10
      ))
        0, 1: write_reg(ADDR_IRQ_ENABLE, pick(32));
        2, 3: write_reg(ADDR_IRQ_STATUS, pick(32), 4'(pick(16)));
        4, 5: read_reg(ADDR_IRQ_STATUS, rdata);
        6: begin
          // Lossless reserves above the buffer, then back
          int unsigned c;
          c = pick(8);
          write_reg(CLASS_BASE + CLASS_STRIDE * c, 32'(pick(2)));
          write_reg(CLASS_BASE + CLASS_STRIDE * c + 'h0C, 32'(pick(2048)));
          read_reg(ADDR_CONFIG_STATUS, rdata);
        end
        7: write_reg(ADDR_CLASS_ENABLE, pick(256));
        8: begin
          // Causes firing in the cycles they are cleared
          event_percent = 40;
          repeat (8) write_reg(ADDR_IRQ_STATUS, 32'h1F);
          event_percent = 1;
        end
        default: repeat (pick(20)) step();
      endcase
    end

    // Reserves exactly at the limit and one above it
    write_reg(ADDR_CLASS_ENABLE, 32'hFF);
    for (int unsigned c = 0; c < 8; c++) begin
      write_reg(CLASS_BASE + CLASS_STRIDE * c, 32'(c < 2));
    end
    repeat (20) begin
      int unsigned first;
      first = pick(RESERVE_LIMIT + 1);
      write_reg(CLASS_BASE + 'h0C, first);
      write_reg(CLASS_BASE + CLASS_STRIDE + 'h0C, RESERVE_LIMIT - first);
      read_reg(ADDR_CONFIG_STATUS, rdata);
      write_reg(CLASS_BASE + CLASS_STRIDE + 'h0C, RESERVE_LIMIT - first + 1);
      read_reg(ADDR_CONFIG_STATUS, rdata);
      read_reg(ADDR_IRQ_STATUS, rdata);
      write_reg(ADDR_IRQ_STATUS, 32'h1F);
    end
    events_on = 1'b0;
  endtask

  // Start counters near the carry into the high word and near the wrap.
  // Events must be quiet, so every count is in the RAM and the accumulators
  // are empty. The write waits until the word is outside the pipeline.
  task automatic preload_counters(int unsigned words);
    repeat (words) begin
      int unsigned                      group;
      int unsigned                      p;
      int unsigned                      index;
      logic        [8*COUNTER_BITS-1:0] word;
      group = pick(NUM_CLASSES + 1);
      p     = pick(NUM_PORTS);
      index = group * NUM_PORTS + p;
      for (int k = 0; k < 8; k++) begin
        longint unsigned value;
        unique case (pick(
            3
        ))
          0: value = 64'h0000_FFFF_FF00 + 64'(pick(256));
          1: value = 64'hFFFF_FFFF_FF00 + 64'(pick(256));
          default: value = next_random(rng_main) & COUNTER_MASK;
        endcase
        // Counters with no source read zero
        if (group < NUM_CLASSES && k == 7) value = 0;
        word[COUNTER_BITS*k+:COUNTER_BITS] = COUNTER_BITS'(value);
        if (group < NUM_CLASSES) class_count[p][group][k] = value;
        else port_count[p][k] = value;
      end
      while ((dut.u_counters.flush_valid && 32'(dut.u_counters.flush_index) == index) ||
             (dut.u_counters.add_valid && 32'(dut.u_counters.add_index) == index) ||
             (dut.u_counters.write_valid && 32'(dut.u_counters.write_index) == index) ||
             !dut.u_counters.word_ready[index]) begin
        step();
      end
      `MCQ_CSR_TB_RAM[index] = word;
      step();
    end
  endtask

  task automatic test_counters();
    int unsigned rates[3] = '{90, 50, 10};
    logic [31:0] rdata;
    int unsigned addr_a;
    int unsigned addr_b;
    reset_all();
    events_on = 1'b1;

    // Every event every cycle, reads back to back
    event_storm = 1'b1;
    gap_percent_zero = 100;
    repeat (300) read_counter(random_counter_addr());
    gap_percent_zero = 60;

    // Core reset does not stop counting
    core_rst_n = 1'b0;
    repeat (300) read_counter(random_counter_addr());
    core_rst_n  = 1'b1;

    // Random rates
    event_storm = 1'b0;
    foreach (rates[i]) begin
      event_percent = rates[i];
      repeat (300) read_counter(random_counter_addr());
    end

    // Drained, every counter exact
    quiet();
    read_all_counters();

    // Carries into the high word and wraps
    preload_counters(NUM_PORTS * 2);
    events_on   = 1'b1;
    event_storm = 1'b1;
    repeat (WORDS + 300) step();
    repeat (200) read_counter(random_counter_addr());
    quiet();
    read_all_counters();

    // The holding register belongs to the last low-word read
    events_on   = 1'b1;
    event_storm = 1'b1;
    repeat (100) begin
      addr_a = random_counter_addr();
      addr_b = random_counter_addr();
      read_reg(addr_a, rdata);
      repeat (pick(50)) step();
      read_reg(addr_b, rdata);
      read_reg(addr_a + 4, rdata);
      read_reg(ADDR_ID, rdata);
      read_reg(random_counter_addr() + 4, rdata);
    end
    quiet();
    read_all_counters();
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    int unsigned list[$];
    rw_addresses(list);
    reset_all();
    repeat (300) write_reg(list[pick(list.size())], 32'(next_random(rng_main)));
    write_reg(ADDR_IRQ_ENABLE, 32'h1F);
    events_on     = 1'b1;
    event_percent = 30;

    // Core reset alone in mid-traffic, with an access in its first free cycle
    repeat (20) begin
      repeat (pick(200)) step();
      core_rst_n = 1'b0;
      repeat (1 + pick(
          100
      )) begin
        if (pick(2) == 0) read_counter(random_counter_addr());
        else step();
      end
      core_rst_n = 1'b1;
      gap_percent_zero = 100;
      read_reg(list[pick(list.size())], rdata);
      read_counter(random_counter_addr());
      gap_percent_zero = 60;
    end

    // Register reset alone with a transfer outstanding
    repeat (60) begin
      int unsigned addr;
      int unsigned delay;
      int unsigned length;
      unique case (pick(
          3
      ))
        0: addr = list[pick(list.size())];
        1: addr = random_counter_addr();
        default: addr = ADDR_IRQ_STATUS;
      endcase
      delay  = pick(6);
      length = 1 + pick(20);
      // The transfer starts a cycle late, because the reset is driven a cycle
      // ahead of csr_rst_n
      fork
        begin
          step();
          if (pick(2) == 0) write_reg(addr, 32'(next_random(rng_main)));
          else read_reg(addr, rdata);
        end
        begin
          repeat (delay) step();
          csr_next_rst_n = 1'b0;
          step();
          if (psel) seen_pending_reset++;
          repeat (length - 1) step();
          csr_next_rst_n = 1'b1;
          step();
        end
      join
      repeat (pick(4)) step();
    end

    // Access in the first cycle after register reset
    repeat (20) begin
      register_reset(1 + pick(10));
      gap_percent_zero = 100;
      if (pick(2) == 0) read_counter(random_counter_addr());
      else write_reg(list[pick(list.size())], 32'(next_random(rng_main)));
      gap_percent_zero = 60;
    end

    // Everything back at reset values
    register_reset(3);
    quiet();
    for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
      read_reg(addr, rdata);
    end
    read_all_counters();
  endtask

  // Low time of port_up through both resets. Every unit answers a flush at
  // once, so that a disable sequence ends well inside PORT_UP_MIN. The rise
  // due after a write of ENABLE is cycle 3 after its completion or the cycle
  // in which port_up has been low for PORT_UP_MIN cycles, whichever is later,
  // where a long register reset counts as PRESET_LOW cycles.
  localparam int unsigned UP_MIN_RESET = 64;
  localparam int unsigned UP_MIN_LONG = 150;
  localparam int unsigned STATUS_DISABLED = 2;

  task automatic wait_disabled(int unsigned p);
    logic [31:0] rdata;
    do begin
      read_reg(PORT_BASE + PORT_STRIDE * p + 'h0C, rdata);
    end while (!rdata[STATUS_DISABLED]);
  endtask

  task automatic write_enable_at(int unsigned p, longint unsigned target);
    while (cycle + 2 < target) step();
    gap_percent_zero = 100;
    write_reg(PORT_BASE + PORT_STRIDE * p, 1);
    gap_percent_zero = 60;
  endtask

  task automatic check_rise(int unsigned p, longint unsigned due, string what);
    longint unsigned start;
    start = cycle;
    while (!(cfg.port_up[p] && rise_cycle[p] > fall_cycle[p]) && cycle - start < 1000) step();
    seen_rise_checks++;
    $display("%s: %s, port %0d fell in cycle %0d, last write completed in %0d, rose in %0d", run_name,
             what, p, fall_cycle[p], completion_cycle, rise_cycle[p]);
    if (rise_cycle[p] != due || !cfg.port_up[p]) begin
      fail($sformatf("%s: port_up of port %0d fell in cycle %0d and rose in cycle %0d, due in %0d",
                     what, p, fall_cycle[p], rise_cycle[p], due));
    end
  endtask

  // First cycle in which port_up may be high by its low time, counted from
  // its last fall or from a long register reset whose first cycle out of
  // reset is end_cycle
  function automatic longint unsigned due_by_fall(int unsigned p, int unsigned up_min);
    return fall_cycle[p] + up_min;
  endfunction

  function automatic longint unsigned due_by_long_reset(longint unsigned end_cycle,
                                                        int unsigned up_min);
    return end_cycle + PRESET_LOW_LAST + 1 + up_min - PRESET_LOW;
  endfunction

  function automatic longint unsigned due_after_write(longint unsigned by_low_time);
    longint unsigned by_write;
    by_write = completion_cycle + 3;
    return (by_write > by_low_time) ? by_write : by_low_time;
  endfunction

  task automatic bring_up(int unsigned p);
    write_reg(PORT_BASE + PORT_STRIDE * p, 1);
    while (!cfg.port_up[p]) step();
    repeat (pick(20)) step();
  endtask

  task automatic test_port_up_resets();
    int unsigned p;
    int unsigned length;
    longint unsigned release_cycle;
    longint unsigned by_low_time;
    reset_all();
    buffers_tied = 1'b1;
    oq_tied      = 1'b1;
    write_reg(ADDR_PORT_UP_MIN, UP_MIN_RESET);

    for (int round = 0; round < 4; round++) begin
      // Both resets for 200 cycles, ENABLE written 47 cycles after the end
      p = pick(NUM_PORTS);
      bring_up(p);
      register_reset(200, 1'b1);
      release_cycle = cycle;
      wait_disabled(p);
      if (cycle + 2 > release_cycle + 47) fail("disable sequence too long for the joint reset case");
      write_enable_at(p, release_cycle + 47);
      check_rise(p, due_after_write(due_by_long_reset(release_cycle, UP_MIN_RESET)),
                 "joint reset of 200 cycles");

      // Core reset of 10 cycles while up, the port staying enabled
      p = pick(NUM_PORTS);
      bring_up(p);
      core_rst_n = 1'b0;
      repeat (10) step();
      core_rst_n = 1'b1;
      check_rise(p, due_by_fall(p, UP_MIN_RESET), "core reset of 10 cycles");

      // Disable, enabled again once DISABLED reads one
      p = pick(NUM_PORTS);
      bring_up(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 0);
      wait_disabled(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 1);
      check_rise(p, due_after_write(due_by_fall(p, UP_MIN_RESET)), "disable");

      // Down for 300 cycles, core reset of 10, ENABLE written 4 cycles after it
      p = pick(NUM_PORTS);
      bring_up(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 0);
      wait_disabled(p);
      while (cycle < fall_cycle[p] + 300) step();
      core_rst_n = 1'b0;
      repeat (10) step();
      core_rst_n    = 1'b1;
      release_cycle = cycle;
      write_enable_at(p, release_cycle + 4);
      check_rise(p, due_after_write(due_by_fall(p, UP_MIN_RESET)), "core reset of 10 cycles while down");

      // Register reset alone while down for 300 cycles
      p = pick(NUM_PORTS);
      bring_up(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 0);
      wait_disabled(p);
      while (cycle + 1 < fall_cycle[p] + 300) step();
      register_reset(1 + pick(10));
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_RESET);
      wait_disabled(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 1);
      check_rise(p, due_after_write(due_by_fall(p, UP_MIN_RESET)), "register reset while down");

      // Register reset alone while up, ENABLE written as soon as DISABLED
      p = pick(NUM_PORTS);
      bring_up(p);
      register_reset(1 + pick(10));
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_RESET);
      wait_disabled(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 1);
      check_rise(p, due_after_write(due_by_fall(p, UP_MIN_RESET)), "register reset while up");

      // Short joint reset while up
      p = pick(NUM_PORTS);
      bring_up(p);
      register_reset(1 + pick(6), 1'b1);
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_RESET);
      wait_disabled(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 1);
      check_rise(p, due_after_write(due_by_fall(p, UP_MIN_RESET)), "short joint reset while up");

      // Down for 300 cycles, register reset of 100 cycles, PORT_UP_MIN raised
      // and ENABLE written as soon as DISABLED. Only the low time from the
      // reset on counts, so the rise waits for the new PORT_UP_MIN.
      p = pick(NUM_PORTS);
      bring_up(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 0);
      wait_disabled(p);
      while (cycle + 1 < fall_cycle[p] + 300) step();
      register_reset(100);
      release_cycle = cycle;
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_LONG);
      wait_disabled(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 1);
      by_low_time = due_by_long_reset(release_cycle, UP_MIN_LONG);
      if (completion_cycle + 3 >= by_low_time) fail("ENABLE written too late for the long reset case");
      check_rise(p, due_after_write(by_low_time), "register reset of 100 cycles while down");
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_RESET);

      // The same with a register reset one cycle either side of PRESET_LOW.
      // One cycle short, the low time since the fall still counts.
      p = pick(NUM_PORTS);
      length = (round % 2 == 0) ? PRESET_LOW - 1 : PRESET_LOW;
      bring_up(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 0);
      wait_disabled(p);
      while (cycle + 1 < fall_cycle[p] + 300) step();
      register_reset(length);
      release_cycle = cycle;
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_LONG);
      wait_disabled(p);
      write_reg(PORT_BASE + PORT_STRIDE * p, 1);
      if (length < PRESET_LOW) begin
        by_low_time = due_by_fall(p, UP_MIN_LONG);
      end else begin
        by_low_time = due_by_long_reset(release_cycle, UP_MIN_LONG);
        if (completion_cycle + 3 >= by_low_time) begin
          fail("ENABLE written too late for the long reset case");
        end
      end
      check_rise(p, due_after_write(by_low_time), $sformatf(
                 "register reset of %0d cycles while down", length));
      write_reg(ADDR_PORT_UP_MIN, UP_MIN_RESET);
    end
    buffers_tied = 1'b0;
    oq_tied      = 1'b0;
  endtask

  // Disables and enables of ports with every unit answering the flush after
  // its own delay, re-enables and core resets in the middle of the sequence,
  // and register resets, which start a flush of every port.
  task automatic test_flush();
    logic [31:0] rdata;
    int unsigned up_min;
    int unsigned p;
    reset_all();
    up_min = pick(40);
    write_reg(ADDR_PORT_UP_MIN, up_min);
    events_on     = 1'b1;
    event_percent = 5;
    for (int q = 0; q < NUM_PORTS; q++) write_reg(PORT_BASE + PORT_STRIDE * q, 1);
    repeat (800) begin
      p = pick(NUM_PORTS);
      unique case (pick(
          14
      ))
        0, 1, 2: write_reg(PORT_BASE + PORT_STRIDE * p, 0);
        3, 4: begin
          if (model_state[p] inside {PORT_DRAIN, PORT_FLUSH, PORT_RELEASE}) begin
            seen_reenable_in_flush++;
          end
          write_reg(PORT_BASE + PORT_STRIDE * p, 1);
        end
        5: begin
          // Disable, then enable again while the sequence runs
          write_reg(PORT_BASE + PORT_STRIDE * p, 0);
          repeat (pick(FLUSH_DRAIN_CYCLES + 20)) step();
          if (model_state[p] inside {PORT_DRAIN, PORT_FLUSH, PORT_RELEASE}) begin
            seen_reenable_in_flush++;
          end
          write_reg(PORT_BASE + PORT_STRIDE * p, 1);
        end
        6, 7: read_reg(PORT_BASE + PORT_STRIDE * p + 'h0C, rdata);
        8: begin
          core_rst_n = 1'b0;
          repeat (1 + pick(up_min + 4)) step();
          core_rst_n = 1'b1;
        end
        9: buffers_tied = !buffers_tied;
        10: begin
          up_min = pick(3) == 0 ? 0 : pick(60);
          write_reg(ADDR_PORT_UP_MIN, up_min);
        end
        11: begin
          // Register reset: every port is disabled and flushed
          register_reset(1 + pick(4));
          write_reg(ADDR_PORT_UP_MIN, up_min);
          repeat (pick(FLUSH_DRAIN_CYCLES + 40)) step();
          for (int q = 0; q < NUM_PORTS; q++) begin
            if (pick(2) == 0) write_reg(PORT_BASE + PORT_STRIDE * q, 1);
          end
        end
        default: repeat (pick(3 * FLUSH_DRAIN_CYCLES)) step();
      endcase
    end

    // Every flush finishes and every port comes back
    buffers_tied = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) write_reg(PORT_BASE + PORT_STRIDE * q, 1);
    repeat (FLUSH_DRAIN_CYCLES + 400 + up_min) step();
    for (int q = 0; q < NUM_PORTS; q++) begin
      read_reg(PORT_BASE + PORT_STRIDE * q + 'h0C, rdata);
      if (rdata[2:0] != 3'b011) fail($sformatf("port %0d status 0x%0h after the run", q, rdata));
    end

    // Flush drops are counted like every other event
    quiet();
    read_all_counters();
  endtask

  // Error logs: first error of each kind, overflow, clear, several ports in
  // one cycle, an error in the cycle of the clear, and random error traffic
  task automatic inject_error(int unsigned n, int unsigned p, ecc_where_t where);
    inject_buffer = '0;
    inject_oq     = '0;
    unique case (n)
      0: inject_buffer.ecc_corrected = 1'b1;
      1: inject_buffer.ecc_uncorrected = 1'b1;
      2: inject_buffer.ptr_corrected = 1'b1;
      3: inject_buffer.ptr_uncorrected = 1'b1;
      4: inject_oq.ecc_corrected = 1'b1;
      default: inject_oq.ecc_uncorrected = 1'b1;
    endcase
    // Sometimes a corrected and an uncorrectable error in one read
    if (pick(4) == 0) begin
      if (n == 0 || n == 1) inject_buffer.ecc_corrected = 1'b1;
      if (n == 2 || n == 3) inject_buffer.ptr_corrected = 1'b1;
      if (n == 4 || n == 5) inject_oq.ecc_corrected = 1'b1;
    end
    inject_buffer.ecc_where = where;
    inject_buffer.ptr_where = where;
    inject_oq.ecc_where     = where;
    inject_port             = p;
    injecting               = 1'b1;
    step();
  endtask

  task automatic read_logs();
    logic [31:0] rdata;
    for (int unsigned n = 0; n < ECC_LOG_COUNT; n++) begin
      read_reg(ADDR_ECC_LOG + ECC_LOG_STRIDE * n, rdata);
      read_reg(ADDR_ECC_LOG + ECC_LOG_STRIDE * n + 4, rdata);
    end
  endtask

  task automatic test_ecc_log();
    logic [31:0] rdata;
    reset_all();
    write_reg(ADDR_IRQ_ENABLE, 32'h18);
    read_logs();
    repeat (400) begin
      int unsigned n;
      n = pick(ECC_LOG_COUNT);
      unique case (pick(
          10
      ))
        0, 1, 2: begin
          inject_error(n, pick(NUM_PORTS), ecc_where_t'(next_random(rng_main)));
          repeat (pick(3)) step();
        end
        3: begin
          // Several ports in one cycle, through the random driver
          events_on     = 1'b1;
          event_percent = 20;
          repeat (1 + pick(3)) step();
          events_on = 1'b0;
        end
        4, 5: write_reg(ADDR_ECC_LOG + ECC_LOG_STRIDE * n, 32'(pick(4)), 4'(pick(16)));
        6: begin
          // Clear in the cycle of an error
          fork
            write_reg(ADDR_ECC_LOG + ECC_LOG_STRIDE * n, 32'h1);
            begin
              while (!psel) step();
              repeat (4) inject_error(n, pick(NUM_PORTS), ecc_where_t'(next_random(rng_main)));
            end
          join
        end
        7: write_reg(ADDR_ECC_LOG + ECC_LOG_STRIDE * n + 4, 32'hFFFF_FFFF);
        8: write_reg(ADDR_IRQ_STATUS, 32'h1F);
        default: read_logs();
      endcase
      if (pick(3) == 0) read_logs();
    end
    read_reg(ADDR_IRQ_STATUS, rdata);
  endtask

  // ---------------------------------------------------------------------------
  // Main program

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "csr_default";
    if (!$value$plusargs("name=%s", run_name)) run_name = {"csr_", test_name};
    rng_main             = seed_from_name(seed_name);
    rng_events           = seed_from_name({seed_name, "_events"});
    rng_flush            = seed_from_name({seed_name, "_flush"});

    errors               = 0;
    seen_port_rise       = 0;
    seen_early_enable    = 0;
    seen_irq_rise        = 0;
    seen_config_error    = 0;
    seen_set_and_clear   = 0;
    seen_counter_reads   = 0;
    seen_wide_reads      = 0;
    seen_pending_reset   = 0;
    seen_flushes         = 0;
    seen_reenable_in_flush = 0;
    seen_reset_in_flush  = 0;
    seen_log_fills       = 0;
    seen_log_overflows   = 0;
    seen_log_clear_with_error = 0;
    seen_rise_checks     = 0;
    buffers_tied         = 1'b0;
    oq_tied              = 1'b0;
    model_up             = '0;
    model_low_known      = '0;
    // csr_rst_n is low from the start, and the monitor does not see the cycle
    // before the first clock edge
    model_reset_run      = 1;
    model_preset_low_due = 1'b0;
    model_preset_low_cycle = 0;
    seen_up              = '0;
    completion_cycle     = 0;
    foreach (model_low[p]) model_low[p] = 0;
    foreach (fall_cycle[p]) fall_cycle[p] = 0;
    foreach (rise_cycle[p]) rise_cycle[p] = 0;
    injecting            = 1'b0;
    inject_port          = 0;
    inject_buffer        = '0;
    inject_oq            = '0;
    longest_register     = 0;
    longest_counter_low  = 0;
    longest_counter_high = 0;
    xfer_start           = 0;
    hold_lower           = 0;
    hold_upper           = 0;
    hold_low             = 0;
    monitor_on           = 1'b0;
    xfer_open            = 1'b0;
    events_on            = 1'b0;
    event_storm          = 1'b0;
    event_percent        = 0;
    psel                 = 1'b0;
    penable              = 1'b0;
    pwrite               = 1'b0;
    paddr                = '0;
    pwdata               = '0;
    pstrb                = '0;
    pprot                = '0;
    csr_next_rst_n       = 1'b0;
    core_rst_n           = 1'b0;
    model_reset();
    clear_counts();

    if (test_name == "regs" || test_name == "all") test_regs();
    if (test_name == "port_up" || test_name == "all") test_port_up();
    if (test_name == "irq" || test_name == "all") test_irq();
    if (test_name == "counters" || test_name == "all") test_counters();
    if (test_name == "reset" || test_name == "all") test_reset();
    if (test_name == "flush" || test_name == "all") test_flush();
    if (test_name == "port_up_resets" || test_name == "all") test_port_up_resets();
    if (test_name == "ecc_log" || test_name == "all") test_ecc_log();
    repeat (10) step();

    // The stimulus must have reached what the test is about
    if (test_name == "port_up" || test_name == "all") begin
      if (seen_port_rise == 0 || seen_early_enable == 0) fail("port_up stimulus too weak");
    end
    if (test_name == "irq" || test_name == "all") begin
      if (seen_irq_rise == 0 || seen_config_error == 0 || seen_set_and_clear == 0) begin
        fail("interrupt stimulus too weak");
      end
    end
    if (test_name == "counters" || test_name == "all") begin
      if (seen_counter_reads == 0 || seen_wide_reads == 0) fail("counter stimulus too weak");
    end
    if (test_name == "reset" || test_name == "all") begin
      if (seen_pending_reset == 0) fail("reset stimulus too weak");
    end
    if (test_name == "port_up_resets" || test_name == "all") begin
      if (seen_rise_checks < 36) fail("port_up reset stimulus too weak");
    end
    if (test_name == "flush" || test_name == "all") begin
      if (seen_flushes < 50 || seen_reenable_in_flush == 0 || seen_reset_in_flush == 0) begin
        fail("flush stimulus too weak");
      end
    end
    if (test_name == "ecc_log" || test_name == "all") begin
      if (seen_log_fills < 20 || seen_log_overflows == 0 || seen_log_clear_with_error == 0) begin
        fail("error log stimulus too weak");
      end
    end
    $display("%s: %0d rises checked against their due cycle", run_name, seen_rise_checks);
    $display("%s: %0d flushes, %0d re-enables and %0d core resets inside a sequence", run_name,
             seen_flushes, seen_reenable_in_flush, seen_reset_in_flush);
    $display("%s: %0d log fills, %0d overflows, %0d clears meeting an error", run_name,
             seen_log_fills, seen_log_overflows, seen_log_clear_with_error);
    $display(
        "%s: %0d cycles, %0d port rises, %0d early enables, %0d irq rises, %0d config errors, %0d set-and-clear, %0d counter reads (%0d during events), %0d resets with a transfer pending",
        run_name, cycle, seen_port_rise, seen_early_enable, seen_irq_rise, seen_config_error,
        seen_set_and_clear, seen_counter_reads, seen_wide_reads, seen_pending_reset);

    $display(
        "%s: longest transfer, first psel cycle to completion: %0d cycles for a register, %0d for a counter low word, %0d for a counter high word",
        run_name, longest_register, longest_counter_low, longest_counter_high);

    if (test_name != "regs" && test_name != "port_up" && test_name != "irq" &&
        test_name != "counters" && test_name != "reset" && test_name != "flush" &&
        test_name != "ecc_log" && test_name != "port_up_resets" && test_name != "all") begin
      fail($sformatf("unknown test %s", test_name));
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", run_name, errors);
      $fatal(1);
    end
    $display("PASS %s", run_name);
    $finish;
  end

endmodule
