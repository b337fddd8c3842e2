// Input buffer and admission testbench: cells in, matchings out, against a reference queue model
module mcq_ingress_buffer_tb;
  import mcq_pkg::*;
  import mcq_unit_random_pkg::*;

  // Ends a failing run with a non-zero exit status
  import "DPI-C" function void exit(int code);

  localparam port_t PORT = port_t'(NUM_PORTS / 2 + 1);
  localparam int unsigned SHARED_CELLS = IB_CELLS - IB_SPARE;
  localparam int unsigned HISTORY_CYCLES = 64;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned LINK_W = PTR_CODE_W + mcq_ingress_buffer_pkg::LINK_FIELDS_W;
  localparam int unsigned BARRIER_BITS = mcq_ingress_buffer_pkg::BARRIER_W;
  localparam int unsigned PLAN_LAG = 8;
  localparam int unsigned HEAD_WAIT_LIMIT = 24;

  typedef enum int {
    CELL_RECEIVING,
    CELL_KILLED,
    CELL_REFUSED,
    CELL_ADMITTED,
    CELL_QUEUED,
    CELL_ISSUED,
    CELL_DONE
  } cell_state_e;

  typedef enum int {
    EV_ADMIT,
    EV_RELEASE,
    EV_FREE,
    EV_COMMIT,
    EV_ISSUE,
    EV_LOST
  } event_kind_e;

  // info.fanout of a multicast cell is the fanout it ends with. The ingress
  // port shows sop_fanout from the first beat, and info.fanout from the beat
  // narrow_beat on, once outputs that went down during arrival are removed.
  // first_fanout is what the first beat showed.
  typedef struct {
    int unsigned                  id;
    cell_info_t                   info;
    port_mask_t                   sop_fanout;
    int unsigned                  narrow_beat;
    port_mask_t                   first_fanout;
    queue_t                       queue_index;
    bit                           credit_owed;
    logic [BEATS-1:0][DATA_W-1:0] data;
    longint                       sop_cycle;
    phase_t                       sop_phase;
    longint                       eop_cycle;
    longint                       kill_cycle;
    int unsigned                  epoch;
    cell_state_e                  state;
    bit                           refused;
  } cell_t;

  typedef struct {
    longint      cycle;
    int unsigned id;
    event_kind_e kind;
    class_t      tclass;
    queue_t      queue_index;
    bit          lossless;
  } history_t;

  typedef struct {
    longint      cycle;
    int unsigned id;
    int unsigned beat;
    bit          corrupt;
  } expect_beat_t;

  // One exact threshold case: exponents, target output (or any), cells stored
  typedef struct {
    int alpha;
    int beta;
    int dest;
    int stored;
  } threshold_round_t;

  // Traffic profile of a test phase
  typedef struct {
    bit          send;
    int unsigned idle_percent;
    int unsigned gap_percent;
    int unsigned abort_percent;
    int unsigned mcast_percent;
    int unsigned drop_credit_percent;
    int unsigned overrun_percent;
    bit          issue;
    int unsigned issue_percent;
    int          dest_focus;
    int          class_focus;
    int          issue_focus;
    bit          sweep;
    int unsigned remove_percent;
    int unsigned mcast_issue_percent;
    int unsigned narrow_percent;
  } profile_t;

  // A matching decided ahead of its issue: one unicast cell, or one
  // multicast cell with the outputs claimed for it
  typedef struct {
    longint      issue_cycle;
    bit          plane;
    bit          mcast;
    int          voq;
    int          mclass;
    int unsigned id;
    port_mask_t  outputs;
  } plan_t;

  // DUT and its links
  logic   clk;
  logic   rst_n;
  phase_t phase;
  logic   rx_credit_valid;
  class_t rx_credit_vc;

  mcq_cfg_if cfg ();
  mcq_cell_if rx_cell ();
  mcq_admit_if admit ();
  mcq_issue_if issue ();
  mcq_sched_count_if count ();
  mcq_mcast_head_if mcast_head ();
  mcq_beat_if readout ();
  mcq_event_if events ();
  mcq_flush_if flush ();
  logic buffer_reinit;

  assign events.ingress = '0;
  assign events.oq      = '0;
  assign events.egress  = '0;

  mcq_slot_timer u_slot_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase)
  );

  mcq_admission u_admission (
      .clk            (clk),
      .port_id        (PORT),
      .rst_n          (rst_n && !buffer_reinit),
      .cfg            (cfg.unit),
      .rx_cell        (rx_cell.sink),
      .admit          (admit.admission),
      .rx_credit_valid(rx_credit_valid),
      .rx_credit_vc   (rx_credit_vc),
      .events         (events.admission_unit)
  );

  mcq_ingress_buffer u_buffer (
      .clk       (clk),
      .port_id   (PORT),
      .rst_n     (rst_n),
      .phase     (phase),
      .cfg       (cfg.unit),
      .rx_cell   (rx_cell.sink),
      .admit     (admit.buffer),
      .issue     (issue.sink),
      .count     (count.buffer),
      .mcast_head(mcast_head.buffer),
      .readout   (readout.src),
      .flush     (flush.buffer),
      .events    (events.buffer_unit),
      .reinit    (buffer_reinit)
  );

  // Run control
  string                             test;
  string                             seed_name;
  // Advanced through next_random, which Verilator does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  longint unsigned                   rng;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned                       run_cycles;
  longint                            cycle;
  bit                                passed;
  bit                                in_reset;

  // Configuration as the model sees it
  class_cfg_t      [NUM_CLASSES-1:0] class_cfg;
  class_mask_t                       class_enable;
  bit                                port_up;
  int unsigned                       epoch;

  // Stimulus
  profile_t                          profile;
  bit                                drv_active;
  int unsigned                       drv_id;
  int unsigned                       drv_beat;
  int unsigned                       drv_gap;
  int unsigned                       drv_abort_after;
  bit                                drv_abort_with_sop;
  int unsigned                       idle_left;
  int unsigned                       next_id;
  int unsigned                       sweep_next;
  int                                balance               [NUM_CLASSES];
  phase_t                            drive_phase;

  // Directed cells: class and abort point of each, the phase of the first
  int                                directed_class        [          $];
  int                                directed_abort        [          $];
  int                                directed_gap          [          $];
  bit                                directed_abort_sop;
  bit                                directed_drop;
  int                                directed_phase;
  int unsigned                       directed_slow_gap;
  int unsigned                       drv_slow_gap;

  // What was driven in the cycle being checked
  bit                                drove_sop;
  int unsigned                       drove_sop_id;
  bit                                drove_beat;
  int unsigned                       drove_beat_id;
  int unsigned                       drove_beat_index;
  bit                                drove_abort;
  int unsigned                       drove_abort_id;
  bit                                drove_drop;
  class_t                            drove_drop_vc;

  // Reference model
  cell_t                             cells                 [int unsigned];
  int unsigned                       voq_cells             [ NUM_QUEUES]  [$];
  int                                len_model             [ NUM_QUEUES];
  int                                admitted_len          [ NUM_QUEUES];
  int                                sched                 [    NUM_VOQ];
  int                                cond                  [    NUM_VOQ];
  int                                occ_model             [NUM_CLASSES];
  int                                lossy_model;
  int                                lost_model;
  history_t                          history               [          $];
  int unsigned                       sop_order             [          $];
  int unsigned                       commit_order          [          $];
  int unsigned                       decision_checks       [          $];
  expect_beat_t                      expect_plane          [          2]  [$];
  longint                            credits_expected      [NUM_CLASSES];
  longint                            credits_received      [NUM_CLASSES];
  bit                                last_verdict_valid;
  bit                                last_verdict_admit;
  bit                                last_verdict_lossless;
  class_t                            last_verdict_class;
  bit                                last_killed_valid;
  int unsigned                       last_killed_id;

  // Error injection and directed matchings
  int                                corrupt_cell;
  int                                corrupt_double_beat;
  int                                forced_voq;
  longint                            forced_cycle;
  int unsigned                       forced_id;
  int unsigned                       reset_left;
  longint                            reset_end_cycle;
  int unsigned                       sops_after_reset;
  logic            [BEAT_CODE_W-1:0] forced_word;
  logic            [ PTR_CODE_W-1:0] forced_pointer;
  logic            [     LINK_W-1:0] forced_link;
  int unsigned                       ecc_corrected_seen;
  int unsigned                       ecc_uncorrected_seen;
  int unsigned                       ptr_corrected_seen;
  int unsigned                       ptr_uncorrected_seen;

  // Multicast scheduler model and order reference
  bit                                mcast_sched_on;
  plan_t                             planned               [          $];
  int                                holds                 [    NUM_VOQ];
  int unsigned                       incs_seen             [    NUM_VOQ];
  int                                head_id               [NUM_CLASSES];
  longint                            advance_at            [NUM_CLASSES];
  longint                            gap_from              [NUM_CLASSES];
  int unsigned                       head_wait             [NUM_CLASSES];
  port_mask_t                        residue               [NUM_CLASSES];
  bit                                head_claimed          [NUM_CLASSES];
  int unsigned                       mc_reads_left         [int unsigned];
  bit                                mc_left_head          [int unsigned];
  ib_addr_t                          mc_addr               [int unsigned];
  int                                a_model               [    NUM_VOQ];
  int                                c_model               [    NUM_VOQ];
  int                                barrier_of            [int unsigned];
  int unsigned                       expect_order          [    NUM_VOQ]  [$];
  bit                                late_claim;
  int                                late_class;
  port_mask_t                        late_outputs;
  bit                                late_first;
  bit                                late_advance;
  int                                head_id_late;
  int                                force_claim_class;
  bit                                force_claim_late;
  longint                            force_claim_done;
  cell_info_t                        directed_info         [          $];
  int unsigned                       max_head_gap;
  int unsigned                       mc_claims;
  int unsigned                       mc_advances;
  int unsigned                       mc_empty_frees;
  int unsigned                       mc_removes;
  int unsigned                       mc_issues;
  int unsigned                       mc_heads;
  int unsigned                       walk_bypasses;

  // Conditional release: whether heads show their residue to the order unit,
  // and tallies of the group events and of the cases the directed tests aim at
  bit                                residue_shown;
  bit                                residue_lag;
  port_mask_t      [NUM_CLASSES-1:0] residue_last;
  int unsigned                       cond_incs_seen        [    NUM_VOQ];
  int unsigned                       cond_promotes;
  int unsigned                       cond_clears;
  int unsigned                       cond_issues;
  int unsigned                       claim_cycle_steps;
  int unsigned                       claims_in_step;
  port_mask_t                        force_claim_mask;
  int unsigned                       walker_holds;

  // Port disable flush: requested ports, outputs no matching may take, outputs
  // no new cell is sent to, cells drained and counted per class
  port_mask_t                        flush_mask;
  longint                            flush_start;
  port_mask_t                        masked_outputs;
  port_mask_t                        avoid_outputs;
  port_mask_t                        outputs_down;
  int unsigned                       cells_narrowed;
  int unsigned                       cells_emptied;
  int unsigned                       drain_pipe            [          $];
  int                                drops_expected        [NUM_CLASSES];
  int                                drops_seen            [NUM_CLASSES];
  int unsigned                       cells_drained;
  int unsigned                       reinits_seen;
  longint                            reinit_cycle;
  int                                reinit_cells;
  int unsigned                       drain_beside_issue;
  int unsigned                       drain_beside_mcast;

  // Tallies
  int unsigned                       cells_sent;
  int unsigned                       cells_admitted;
  int unsigned                       cells_refused;
  int unsigned                       cells_aborted;
  int unsigned                       cells_read;
  int unsigned                       protocol_errors;
  int unsigned                       congestion_drops;
  int unsigned                       killed_refusals       [     BEATS];
  int unsigned                       killed_admits;
  int unsigned                       ambiguous_verdicts;
  int unsigned                       drop_credits;
  int unsigned                       aborts_with_sop;
  int unsigned                       aborts_with_drop;
  phase_t                            aborted_sop_phase;
  int unsigned                       same_voq_streak;
  int unsigned                       max_streak;
  int                                last_issue_voq;
  int unsigned                       max_stored;

  task automatic fail(string reason);
    report_tallies();
    $display("FAIL %s: %s (cycle %0d)", test_name(), reason, cycle);
    exit(1);
  endtask

  function automatic void report_tallies();
    $display(
        "cells sent %0d admitted %0d refused %0d (congestion %0d protocol %0d, %0d near a boundary) aborted %0d read %0d",
        cells_sent, cells_admitted, cells_refused, congestion_drops, protocol_errors,
        ambiguous_verdicts, cells_aborted, cells_read);
    $display("cells killed before their verdict: %0d refused (%0d one cycle, %0d two cycles after the first beat), %0d admitted",
             killed_refusals[1] + killed_refusals[2], killed_refusals[1], killed_refusals[2],
             killed_admits);
    $display("drop credits %0d, longest run of matchings on one VOQ %0d, most cells stored %0d",
             drop_credits, max_streak, max_stored);
    $display(
        "multicast heads %0d claims %0d issues %0d advances %0d (%0d freed unclaimed) removals %0d, longest advance to next head %0d cycles",
        mc_heads, mc_claims, mc_issues, mc_advances, mc_empty_frees, mc_removes, max_head_gap);
  endfunction

  function automatic string test_name();
`ifdef MCQ_ASAP7_MACROS
    return $sformatf("ingress_buffer_%s_p%0d_macros", test, NUM_PORTS);
`else
    return $sformatf("ingress_buffer_%s_p%0d", test, NUM_PORTS);
`endif
  endfunction

  // Random helpers
  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : int'(next_random(rng) % longint'(limit));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Admission thresholds as the specification states them
  function automatic int scaled(int free_cells, logic signed [EXP_W-1:0] exponent);
    int shift;
    shift = int'(exponent);
    if (free_cells <= 0) return 0;
    return (shift < 0) ? (free_cells >>> (-shift)) : (free_cells <<< shift);
  endfunction

  function automatic int pool_model();
    int reserves;
    reserves = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_cfg[c].lossless && class_enable[c]) reserves += int'(class_cfg[c].ll_credits);
    end
    return (reserves > SHARED_CELLS) ? 0 : SHARED_CELLS - reserves;
  endfunction

  function automatic int stored_cells();
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) total += occ_model[c];
    return total;
  endfunction

  function automatic queue_t queue_of(logic mcast, port_t dest, class_t tclass);
    return mcast ? queue_t'(NUM_VOQ) + queue_t'(tclass) : queue_t'(voq_index(dest, tclass));
  endfunction

  // Model history
  function automatic void record(event_kind_e kind, int unsigned id, class_t tclass,
                                 queue_t queue_index, bit lossless);
    history_t item;
    item.cycle = cycle;
    item.id = id;
    item.kind = kind;
    item.tclass = tclass;
    item.queue_index = queue_index;
    item.lossless = lossless;
    history.push_back(item);
    case (kind)
      EV_ADMIT: begin
        occ_model[tclass]++;
        admitted_len[queue_index]++;
        if (!lossless) lossy_model++;
      end
      EV_RELEASE: begin
        occ_model[tclass]--;
        admitted_len[queue_index]--;
        if (!lossless) lossy_model--;
      end
      EV_FREE: begin
        occ_model[tclass]--;
        if (!lossless) lossy_model--;
      end
      EV_COMMIT: len_model[queue_index]++;
      EV_ISSUE: begin
        len_model[queue_index]--;
        admitted_len[queue_index]--;
      end
      EV_LOST:   lost_model++;
      default:   ;
    endcase
  endfunction

  // A cell counts in its queue's length for admission from its verdict until
  // a matching takes it
  function automatic int delta_len(history_t item, queue_t queue_index);
    if (item.queue_index != queue_index) return 0;
    if (item.kind == EV_ADMIT) return 1;
    if (item.kind == EV_RELEASE || item.kind == EV_ISSUE) return -1;
    return 0;
  endfunction

  function automatic int delta_occ(history_t item, class_t tclass);
    if (item.tclass != tclass) return 0;
    if (item.kind == EV_ADMIT) return 1;
    if (item.kind == EV_RELEASE || item.kind == EV_FREE) return -1;
    return 0;
  endfunction

  function automatic int delta_used(history_t item);
    if (item.kind == EV_LOST) return 1;
    if (item.lossless) return 0;
    if (item.kind == EV_ADMIT) return 1;
    if (item.kind == EV_RELEASE || item.kind == EV_FREE) return -1;
    return 0;
  endfunction

  // Credits owed by a cell that ends now
  function automatic void cell_ended(int unsigned id);
    if (cells[id].credit_owed && port_up && cells[id].epoch == epoch) begin
      credits_expected[cells[id].info.vc]++;
    end
  endfunction

  // The verdict must be the one the rule gives, except where an event close to
  // the first beat could fall on either side of the lookup.
  task automatic check_decision(int unsigned id);
    cell_t  record_of;
    longint start;
    int len_low, len_high, occ_low, occ_high, used_low, used_high;
    int len_amb_low, len_amb_high, occ_amb_low, occ_amb_high, used_amb_low, used_amb_high;
    int free_low, free_high;
    bit possible, certain, admitted;
    record_of = cells[id];
    start = record_of.sop_cycle;
    len_low = admitted_len[record_of.queue_index];
    occ_low = occ_model[record_of.info.tclass];
    used_low = lossy_model + lost_model;
    len_amb_low = 0;
    len_amb_high = 0;
    occ_amb_low = 0;
    occ_amb_high = 0;
    used_amb_low = 0;
    used_amb_high = 0;
    foreach (history[k]) begin
      int dl, doc, du;
      history_t item;
      item = history[k];
      if (item.cycle < start - longint'(WINDOW)) continue;
      dl  = delta_len(item, record_of.queue_index);
      doc = delta_occ(item, record_of.info.tclass);
      du  = delta_used(item);
      len_low -= dl;
      occ_low -= doc;
      used_low -= du;
      if (item.id == id || item.cycle > start + longint'(WINDOW)) continue;
      if (item.kind == EV_ADMIT && item.cycle < start) begin
        len_low += dl;
        occ_low += doc;
        used_low += du;
        continue;
      end
      if (dl < 0) len_amb_low += dl;
      else len_amb_high += dl;
      if (doc < 0) occ_amb_low += doc;
      else occ_amb_high += doc;
      if (du < 0) used_amb_low += du;
      else used_amb_high += du;
    end
    len_high  = len_low + len_amb_high;
    len_low   = len_low + len_amb_low;
    occ_high  = occ_low + occ_amb_high;
    occ_low   = occ_low + occ_amb_low;
    used_high = used_low + used_amb_high;
    used_low  = used_low + used_amb_low;
    free_low  = pool_model() - used_high;
    free_high = pool_model() - used_low;

    if (record_of.info.lossless) begin
      possible = occ_low < int'(class_cfg[record_of.info.tclass].ll_credits);
      certain  = occ_high < int'(class_cfg[record_of.info.tclass].ll_credits);
    end else begin
      possible = free_high > 0 &&
          len_low < scaled(free_high, class_cfg[record_of.info.tclass].alpha_exp) &&
          occ_low < scaled(free_high, class_cfg[record_of.info.tclass].beta_exp);
      certain = free_low > 0 &&
          len_high < scaled(free_low, class_cfg[record_of.info.tclass].alpha_exp) &&
          occ_high < scaled(free_low, class_cfg[record_of.info.tclass].beta_exp);
    end
    admitted = !record_of.refused;
    if (possible != certain) ambiguous_verdicts++;
    if (admitted && !possible) begin
      fail($sformatf(
           "cell %0d admitted against the rule (queue %0d len %0d..%0d occ %0d..%0d free %0d..%0d)",
           id,
           record_of.queue_index,
           len_low,
           len_high,
           occ_low,
           occ_high,
           free_low,
           free_high
           ));
    end
    if (!admitted && certain) begin
      fail($sformatf(
           "cell %0d refused against the rule (queue %0d len %0d..%0d occ %0d..%0d free %0d..%0d)",
           id,
           record_of.queue_index,
           len_low,
           len_high,
           occ_low,
           occ_high,
           free_low,
           free_high
           ));
    end
  endtask

  // Configuration
  task automatic apply_config();
    cfg.glb.class_enable <= class_enable;
    cfg.glb.starter_qps <= 1'b0;
    cfg.glb.iter_budget <= ITER_W'(ITER_MAX);
    cfg.glb.mcast_weight <= '0;
    cfg.glb.port_up_min <= '0;
    cfg.cls <= class_cfg;
  endtask

  task automatic set_port_up(bit up);
    port_mask_t mask;
    mask = ~outputs_down;
    mask[PORT] = up;
    // The CSR raises port_up_next a cycle ahead of port_up. We change both
    // together, which only delays the first credit after a rise by a cycle.
    cfg.port_up <= mask;
    cfg.port_up_next <= mask;
    if (up && !port_up) begin
      epoch++;
      // A first beat driven for the same cycle as the rise sees port_up high
      foreach (cells[id]) begin
        if (cells[id].state == CELL_RECEIVING && cells[id].sop_cycle < 0) cells[id].epoch = epoch;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        credits_expected[c] = (class_cfg[c].lossless && class_enable[c])
            ? longint'(class_cfg[c].ll_credits) : 0;
        credits_received[c] = 0;
      end
    end
    if (!up) begin
      for (int c = 0; c < NUM_CLASSES; c++) balance[c] = 0;
    end
    port_up = up;
  endtask

  // Stimulus
  function automatic bit vc_needs_credit(class_t vc);
    return class_cfg[vc].lossless;
  endfunction

  function automatic int unsigned new_cell();
    cell_t record_of;
    class_t enabled_list[NUM_CLASSES];
    int unsigned enabled_count;
    record_of.id = next_id;
    next_id += 1;
    enabled_count = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_enable[c]) begin
        enabled_list[enabled_count] = class_t'(c);
        enabled_count += 1;
      end
    end
    record_of.info = '0;
    record_of.info.tclass = (profile.class_focus >= 0) ? class_t'(profile.class_focus)
                                                  : enabled_list[below(enabled_count)];
    record_of.info.mcast = chance(profile.mcast_percent);
    record_of.info.dest = (profile.dest_focus >= 0) ? port_t'(profile.dest_focus) :
        port_t'(below(NUM_PORTS));
    for (int k = 0; k < NUM_PORTS && avoid_outputs[record_of.info.dest]; k++) begin
      record_of.info.dest = port_t'((int'(record_of.info.dest) + 1) % NUM_PORTS);
    end
    // A sweep walks every VOQ in turn
    if (profile.sweep) begin
      record_of.info.dest   = port_t'((sweep_next / NUM_CLASSES) % NUM_PORTS);
      record_of.info.tclass = class_t'(sweep_next % NUM_CLASSES);
      record_of.info.mcast  = 1'b0;
      sweep_next++;
    end
    for (int p = 0; p < NUM_PORTS; p++) record_of.info.fanout[p] = chance(50);
    record_of.info.lossless = class_cfg[record_of.info.tclass].lossless;
    // A lossless class is charged on its own credit class, a lossy one mostly
    // on its own and sometimes on any
    record_of.info.vc = (record_of.info.lossless || chance(80)) ? record_of.info.tclass :
        class_t'(below(NUM_CLASSES));
    if (directed_info.size() > 0) begin
      record_of.info = directed_info.pop_front();
      record_of.info.lossless = class_cfg[record_of.info.tclass].lossless;
      record_of.info.vc = record_of.info.tclass;
    end
    record_of.queue_index =
        queue_of(record_of.info.mcast, record_of.info.dest, record_of.info.tclass);
    if (directed_class.size() > 0) begin
      record_of.info.tclass = class_t'(directed_class[0]);
      record_of.info.mcast = 1'b0;
      record_of.info.lossless = class_cfg[record_of.info.tclass].lossless;
      record_of.info.vc = record_of.info.tclass;
      record_of.queue_index =
          queue_of(record_of.info.mcast, record_of.info.dest, record_of.info.tclass);
    end
    record_of.credit_owed = class_cfg[record_of.info.vc].lossless;
    for (int b = 0; b < BEATS; b++) begin
      for (int w = 0; w < DATA_W / 64; w++) record_of.data[b][w*64+:64] = next_random(rng);
      record_of.data[b][31:0]  = record_of.id;
      record_of.data[b][39:32] = 8'(b);
    end
    // The header keeps the fanout as sent, and the ingress port has taken the
    // ports that are down out of info.fanout
    if (record_of.info.mcast) begin
      port_mask_t stripped;
      stripped = chance(20) ? port_mask_t'(next_random(rng)) & ~record_of.info.fanout : '0;
      record_of.data[0][HDR_FANOUT_LSB+:NUM_PORTS] = record_of.info.fanout | stripped;
    end
    // Outputs that go down while the cell arrives
    record_of.sop_fanout  = record_of.info.fanout;
    record_of.narrow_beat = 1 + below(BEATS - 1);
    if (record_of.info.mcast && chance(profile.narrow_percent)) begin
      port_mask_t lost;
      lost = chance(20) ? record_of.info.fanout : random_subset(record_of.info.fanout, 1'b0);
      record_of.info.fanout &= ~lost;
      record_of.data[0][HDR_FANOUT_LSB+:NUM_PORTS] |= lost;
      record_of.sop_fanout = record_of.info.fanout | lost;
    end
    record_of.sop_cycle = -1;
    record_of.eop_cycle = -1;
    record_of.kill_cycle = -1;
    record_of.epoch = epoch;
    record_of.state = CELL_RECEIVING;
    record_of.refused = 1'b0;
    cells[record_of.id] = record_of;
    return record_of.id;
  endfunction

  // Whether the sender may start a cell on vc now
  function automatic bit may_send(class_t vc);
    if (!vc_needs_credit(vc)) return 1'b1;
    return balance[vc] > 0 || chance(profile.overrun_percent);
  endfunction

  task automatic drive_idle_cell();
    rx_cell.beat_valid <= 1'b0;
    rx_cell.beat_sop   <= 1'b0;
    rx_cell.beat_eop   <= 1'b0;
    rx_cell.abort      <= 1'b0;
  endtask

  task automatic drive_beat(int unsigned id, int unsigned beat);
    cell_info_t shown;
    rx_cell.beat_valid <= 1'b1;
    rx_cell.beat_sop   <= beat == 0;
    rx_cell.beat_eop   <= beat == BEATS - 1;
    rx_cell.beat_data  <= cells[id].data[beat];
    // An output that is down on any beat is gone for the rest of the cell
    cells[id].info.fanout &= ~outputs_down;
    cells[id].sop_fanout &= ~outputs_down;
    shown = cells[id].info;
    if (beat < cells[id].narrow_beat) shown.fanout = cells[id].sop_fanout;
    if (beat == 0) begin
      rx_cell.info <= shown;
      cells[id].first_fanout = shown.fanout;
    end else begin
      rx_cell.info.fanout <= shown.fanout;
    end
    if (beat == BEATS - 1 && cells[id].info.mcast
        && cells[id].first_fanout != cells[id].info.fanout) begin
      cells_narrowed++;
      if (cells[id].info.fanout == '0) cells_emptied++;
    end
    drove_beat       = 1'b1;
    drove_beat_id    = id;
    drove_beat_index = beat;
  endtask

  // Start a cell in the next cycle if the profile and the credits allow
  task automatic try_start_cell();
    int unsigned id;
    if (!profile.send || in_reset) return;
    if (idle_left > 0) begin
      idle_left--;
      return;
    end
    if (directed_phase >= 0 && int'(drive_phase) != directed_phase) return;
    // A few draws, so that a cell without credit does not leave the cycle idle
    for (int attempt = 0; attempt < 4; attempt++) begin
      id = new_cell();
      if (may_send(cells[id].info.vc)) break;
      cells.delete(id);
      next_id--;
      if (attempt == 3) return;
    end
    if (vc_needs_credit(cells[id].info.vc)) balance[cells[id].info.vc]--;
    if (directed_class.size() > 0) void'(directed_class.pop_front());
    if (cycle == reset_end_cycle) sops_after_reset++;
    drv_active = 1'b1;
    drv_id = id;
    drv_beat = 1;
    // The next cell started takes directed_slow_gap idle cycles before each beat
    drv_slow_gap = directed_slow_gap;
    directed_slow_gap = 0;
    drv_gap = drv_slow_gap > 0 ? drv_slow_gap : chance(profile.gap_percent) ? 1 + below(3) : 0;
    drv_abort_after = chance(profile.abort_percent) ? 1 + below(BEATS - 1) : 0;
    drv_abort_with_sop = chance(50);
    if (directed_abort.size() > 0) begin
      drv_abort_after = directed_abort.pop_front();
      drv_abort_with_sop = directed_abort_sop;
      directed_phase = -1;
    end
    if (directed_gap.size() > 0) drv_gap = directed_gap.pop_front();
    drive_beat(id, 0);
    drove_sop = 1'b1;
    drove_sop_id = id;
    idle_left = chance(profile.idle_percent) ? 1 + below(6) : 0;
  endtask

  task automatic drive_cells();
    drove_sop   = 1'b0;
    drove_beat  = 1'b0;
    drove_abort = 1'b0;
    drive_idle_cell();
    if (drv_active) begin
      if (drv_gap > 0) begin
        drv_gap--;
      end else if (drv_abort_after != 0 && drv_beat == drv_abort_after) begin
        rx_cell.abort <= 1'b1;
        drove_abort = 1'b1;
        drove_abort_id = drv_id;
        drv_active = 1'b0;
        if (drv_abort_with_sop) idle_left = 0;
        else return;
      end else begin
        drive_beat(drv_id, drv_beat);
        drv_beat++;
        if (drv_beat == BEATS) drv_active = 1'b0;
        else if (drv_slow_gap > 0) drv_gap = drv_slow_gap;
        else drv_gap = chance(profile.gap_percent) ? 1 + below(2) : 0;
        return;
      end
    end
    if (!drv_active) try_start_cell();
  endtask

  task automatic drive_drop_credit();
    class_t vc;
    rx_cell.drop_credit_valid <= 1'b0;
    drove_drop = 1'b0;
    if (!profile.send || in_reset) return;
    if (directed_drop && drove_abort) begin
      vc = cells[drove_abort_id].info.vc;
    end else if (chance(profile.drop_credit_percent)) begin
      vc = class_t'(below(NUM_CLASSES));
    end else begin
      return;
    end
    if (vc_needs_credit(vc)) begin
      if (balance[vc] <= 0) return;
      balance[vc]--;
    end
    rx_cell.drop_credit_valid <= 1'b1;
    rx_cell.drop_credit_vc <= vc;
    drove_drop = 1'b1;
    drove_drop_vc = vc;
  endtask

  // Multicast scheduler model. A matching is decided PLAN_LAG cycles before
  // its issue, and its claims are presented when it is decided, so several
  // matchings are in flight as in the switch. The order masks are used as the
  // multicast scheduler uses them, and the output-order check below judges
  // the result.
  function automatic bit visible(int c, int j);
    int v;
    v = int'(voq_index(port_t'(j), class_t'(c)));
    if (!residue[c][j]) return 1'b0;
    if (mcast_head.order_block[c][j] === 1'b1) return 1'b0;
    if (mcast_head.order_single[c][j] === 1'b1 && holds[v] == 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic port_mask_t visible_set(int c);
    port_mask_t mask;
    mask = '0;
    for (int j = 0; j < NUM_PORTS; j++) mask[j] = visible(c, j);
    return mask;
  endfunction

  // Cells released so far by the model's rule: every older multicast cell of
  // the class naming the output has been claimed for it (or had it removed)
  function automatic int releasable(int v);
    int n;
    n = 0;
    foreach (voq_cells[v][k]) begin
      if (barrier_of[voq_cells[v][k]] > c_model[v]) break;
      n++;
    end
    return n;
  endfunction

  // Cells the order unit may count conditionally as well: those one claim
  // short, right behind the releasable ones
  function automatic int cond_releasable(int v);
    int n;
    n = 0;
    foreach (voq_cells[v][k]) begin
      if (barrier_of[voq_cells[v][k]] > c_model[v] + 1) break;
      n++;
    end
    return n;
  endfunction

  // A conditional group may be taken once the model has claimed its head for
  // the output in an older matching, which brings every cell of it in reach
  function automatic int takeable(int v);
    if (cond[v] > 0 && releasable(v) >= sched[v] + cond[v]) return sched[v] + cond[v];
    return sched[v];
  endfunction

  function automatic port_mask_t random_subset(port_mask_t mask, bit all);
    port_mask_t pick;
    if (all) return mask;
    pick = mask & port_mask_t'(next_random(rng));
    if (pick == '0) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (mask[j]) begin
          pick[j] = 1'b1;
          break;
        end
      end
    end
    return pick;
  endfunction

  // A cell whose last read-out ended after it left its head is freed
  function automatic void mcast_cell_done(int unsigned id);
    record(EV_FREE, id, cells[id].info.tclass, cells[id].queue_index, cells[id].info.lossless);
    cell_ended(id);
    cells[id].state = CELL_DONE;
    cells.delete(id);
    mc_reads_left.delete(id);
    mc_addr.delete(id);
  endfunction

  // The head of class c leaves: the DUT sees advance in the driven cycle
  function automatic void head_leaves(int c);
    int unsigned id;
    id = voq_cells[NUM_VOQ+c].pop_front();
    if (id != head_id[c]) $display("model head mismatch");
    record(EV_ISSUE, id, cells[id].info.tclass, queue_t'(NUM_VOQ + c), cells[id].info.lossless);
    head_id[c] = -1;
    advance_at[c] = cycle;
    // Latency to the next head counts only when that cell is long stored
    gap_from[c] = -1;
    if (voq_cells[NUM_VOQ+c].size() > 0) begin
      if (cells[voq_cells[NUM_VOQ+c][0]].eop_cycle + 8 <= cycle) gap_from[c] = cycle;
    end
    mc_advances++;
    if (mc_reads_left[id] == 0) begin
      if (!head_claimed[c]) mc_empty_frees++;
      mcast_cell_done(id);
    end else begin
      mc_left_head[id] = 1'b1;
    end
    head_claimed[c] = 1'b0;
  endfunction

  function automatic void claim_model(int c, port_mask_t outputs);
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (outputs[j]) c_model[int'(voq_index(port_t'(j), class_t'(c)))]++;
    end
    residue[c] &= ~outputs;
  endfunction

  // Outputs removed from a head without a claim are not delivered
  task automatic remove_outputs(int c, port_mask_t outputs);
    int unsigned id;
    id = head_id[c];
    claim_model(c, outputs);
    for (int j = 0; j < NUM_PORTS; j++) begin
      int v;
      if (!outputs[j]) continue;
      v = int'(voq_index(port_t'(j), class_t'(c)));
      foreach (expect_order[v][k]) begin
        if (expect_order[v][k] == id) begin
          expect_order[v].delete(k);
          break;
        end
      end
    end
    mcast_head.remove_valid   <= 1'b1;
    mcast_head.remove_class   <= class_t'(c);
    mcast_head.remove_outputs <= outputs;
    mc_removes++;
    drops_expected[c] += $countones(outputs);
    if (residue[c] == '0) begin
      mcast_head.advance_valid <= 1'b1;
      mcast_head.advance_class <= class_t'(c);
      head_leaves(c);
    end
  endtask

  // Decide the matching that issues PLAN_LAG cycles from now
  task automatic decide(bit plane);
    plan_t plan;
    int uc[$];
    int mc[$];
    int c;
    port_mask_t vis;
    port_mask_t first_part;
    bit split;
    plan.issue_cycle = cycle + longint'(PLAN_LAG);
    plan.plane = plane;
    plan.mcast = 1'b0;
    plan.voq = -1;
    plan.id = 0;
    plan.outputs = '0;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (takeable(v) > holds[v] && !masked_outputs[v/NUM_CLASSES]) uc.push_back(v);
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (head_id[k] >= 0 && visible_set(k) != '0) mc.push_back(k);
    end
    // A head with an empty fanout leaves at once without a claim
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (head_id[k] >= 0 && residue[k] == '0 && !head_claimed[k] && !late_claim) begin
        mcast_head.advance_valid <= 1'b1;
        mcast_head.advance_class <= class_t'(k);
        head_leaves(k);
        return;
      end
    end
    if (force_claim_class >= 0) begin
      mc.delete();
      uc.delete();
      if (head_id[force_claim_class] >= 0 && visible_set(force_claim_class) != '0)
        mc.push_back(force_claim_class);
      else return;
    end

    // Removal of outputs from a head instead of a matching
    if (force_claim_class < 0 && chance(profile.remove_percent)) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (head_id[k] >= 0 && residue[k] != '0 && !late_claim) begin
          remove_outputs(k, random_subset(residue[k], chance(30)));
          return;
        end
      end
    end

    if (mc.size() > 0 && (uc.size() == 0 || chance(profile.mcast_issue_percent))) begin
      c = mc[below(mc.size())];
      vis = visible_set(c);
      plan.mcast = 1'b1;
      plan.mclass = c;
      plan.id = head_id[c];
      plan.outputs = random_subset(vis, force_claim_class >= 0 || chance(50));
      if (force_claim_class >= 0 && (plan.outputs & force_claim_mask) != '0)
        plan.outputs &= force_claim_mask;
      split = force_claim_late ||
          (!force_claim_class_set() && chance(30) && $countones(plan.outputs) > 1);
      first_part = plan.outputs;
      if (split) begin
        if (force_claim_late) first_part = '0;
        else first_part = plan.outputs & port_mask_t'(next_random(rng));
      end
      claim_model(c, plan.outputs);
      if ($test$plusargs("trace_plans"))
        $display("plan %0d: claim of cell %0d class %0d outputs %b", cycle, plan.id, c, plan.outputs);
      head_claimed[c] = 1'b1;
      mc_reads_left[plan.id]++;
      mc_claims++;
      if (first_part != '0) begin
        mcast_head.claim_valid   <= 1'b1;
        mcast_head.claim_class   <= class_t'(c);
        mcast_head.claim_outputs <= first_part;
        mcast_head.claim_first   <= 1'b1;
      end
      if (first_part != plan.outputs) begin
        late_claim   = 1'b1;
        late_class   = c;
        late_outputs = plan.outputs & ~first_part;
        late_first   = first_part == '0;
        late_advance = residue[c] == '0;
        head_id_late = head_id[c];
      end else if (residue[c] == '0) begin
        mcast_head.advance_valid <= 1'b1;
        mcast_head.advance_class <= class_t'(c);
        head_leaves(c);
      end
      if (force_claim_class >= 0) begin
        force_claim_class = -1;
        force_claim_done  = cycle;
      end
    end else if (uc.size() > 0) begin
      plan.voq = uc[below(uc.size())];
      holds[plan.voq]++;
      if ($test$plusargs("trace_plans"))
        $display("plan %0d: unicast VOQ %0d, counts %0d and %0d, holds %0d, front cell %0d", cycle,
                 plan.voq, sched[plan.voq], cond[plan.voq], holds[plan.voq], voq_cells[plan.voq][0]);
    end else begin
      return;
    end
    planned.push_back(plan);
  endtask

  function automatic bit force_claim_class_set();
    return force_claim_class >= 0;
  endfunction

  // Deliveries of one issued matching, in issue order per output and class
  task automatic deliver(int unsigned id, int c, port_mask_t outputs);
    for (int j = 0; j < NUM_PORTS; j++) begin
      int v;
      if (!outputs[j]) continue;
      v = int'(voq_index(port_t'(j), class_t'(c)));
      if (expect_order[v].size() == 0 || expect_order[v][0] != id)
        fail($sformatf(
             "cell %0d (multicast %0d) reaches output %0d class %0d out of order (expected cell %0d)",
             id,
             cells[id].info.mcast,
             j,
             c,
             expect_order[v].size() > 0 ? int'(expect_order[v][0]) : -1
             ));
      void'(expect_order[v].pop_front());
    end
  endtask

  task automatic drive_mcast_sched(phase_t next_phase);
    issue_in_t [NUM_PORTS-1:0] by_input;
    issue_out_t [NUM_PORTS-1:0] by_output;
    bit plane;
    // Other inputs' traffic is random, but no output reads this input unless
    // the model issues a multicast cell of it below
    for (int p = 0; p < NUM_PORTS; p++) begin
      by_input[p]  = issue_in_t'(next_random(rng));
      by_output[p] = issue_out_t'(next_random(rng));
      if (by_output[p].src == port_t'(PORT)) by_output[p].valid = 1'b0;
    end
    by_input[PORT].valid = 1'b0;
    issue.valid <= 1'b0;
    issue.by_input <= by_input;
    issue.by_output <= by_output;
    mcast_head.claim_valid <= 1'b0;
    mcast_head.claim_outputs <= port_mask_t'(next_random(rng));
    mcast_head.claim_first <= 1'b0;
    mcast_head.advance_valid <= 1'b0;
    mcast_head.remove_valid <= 1'b0;
    mcast_head.remove_outputs <= port_mask_t'(next_random(rng));
    mcast_head.issue_addr <= ib_addr_t'(next_random(rng));
    if (in_reset) return;

    if (late_claim) begin
      mcast_head.claim_valid   <= 1'b1;
      mcast_head.claim_class   <= class_t'(late_class);
      mcast_head.claim_outputs <= late_outputs;
      mcast_head.claim_first   <= late_first;
      if (late_advance) begin
        mcast_head.advance_valid <= 1'b1;
        mcast_head.advance_class <= class_t'(late_class);
        head_leaves(late_class);
      end
      late_claim = 1'b0;
    end

    if (next_phase != ISSUE_PHASE_A && next_phase != ISSUE_PHASE_B) return;
    plane = next_phase == ISSUE_PHASE_B;
    issue.valid <= 1'b1;
    issue.plane <= plane;

    if (planned.size() > 0 && planned[0].issue_cycle == cycle) begin
      plan_t plan;
      plan = planned.pop_front();
      by_input[PORT].valid = 1'b1;
      by_input[PORT].tclass = plan.mcast ? class_t'(plan.mclass) : class_t'(plan.voq % NUM_CLASSES);
      by_input[PORT].dest = plan.mcast ? port_t'(below(NUM_PORTS)) :
          port_t'(plan.voq / NUM_CLASSES);
      by_input[PORT].mcast = plan.mcast;
      issue.by_input <= by_input;
      if (plan.mcast) begin
        expect_beat_t item;
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (plan.outputs[j]) begin
            by_output[j].valid  = 1'b1;
            by_output[j].src    = port_t'(PORT);
            by_output[j].tclass = class_t'(plan.mclass);
            by_output[j].mcast  = 1'b1;
          end
        end
        issue.by_output <= by_output;
        mcast_head.issue_addr <= mc_addr[plan.id];
        deliver(plan.id, plan.mclass, plan.outputs);
        for (int b = 0; b < BEATS; b++) begin
          item.cycle = cycle + longint'(IB_RD_LAT) + longint'(b);
          item.id = plan.id;
          item.beat = b;
          item.corrupt = 1'b0;
          expect_plane[plane].push_back(item);
        end
        mc_issues++;
      end else begin
        holds[plan.voq]--;
        issue_cell(plan.voq, plane, cycle);
      end
    end else if (planned.size() > 0 && planned[0].issue_cycle < cycle) begin
      fail("planned matching missed its issue");
    end

    if (profile.issue && chance(profile.issue_percent)) decide(plane);
  endtask

  // Heads as the DUT shows them in the cycle that ended
  task automatic check_heads();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bit shown;
      shown = mcast_head.head_valid[c] === 1'b1;
      if (advance_at[c] >= 0 && cycle == advance_at[c] + 1 && shown)
        fail($sformatf("class %0d head still shown after its advance", c));
      if (head_id[c] >= 0) begin
        if (!shown && !(late_claim && late_advance && late_class == c))
          fail($sformatf("class %0d head withdrawn without an advance", c));
        if (shown && mcast_head.head_addr[c] !== mc_addr[head_id[c]])
          fail($sformatf("class %0d head address changed", c));
        continue;
      end
      if (!shown) begin
        if (voq_cells[NUM_VOQ+c].size() > 0) begin
          head_wait[c]++;
          if (head_wait[c] > HEAD_WAIT_LIMIT)
            fail($sformatf("class %0d head not shown for %0d cycles", c, head_wait[c]));
        end
        continue;
      end
      if (advance_at[c] >= 0 && cycle == advance_at[c]) continue;
      if (voq_cells[NUM_VOQ+c].size() == 0) fail($sformatf("class %0d head of an empty queue", c));
      if (advance_at[c] >= 0 && cycle < advance_at[c] + 3)
        fail($sformatf("class %0d head shown %0d cycles after the advance", c, cycle - advance_at[c]
             ));
      head_id[c] = voq_cells[NUM_VOQ+c][0];
      if (mcast_head.head_fanout[c] !== cells[head_id[c]].info.fanout)
        fail($sformatf(
             "class %0d head fanout %h, cell %0d has %h",
             c,
             mcast_head.head_fanout[c],
             head_id[c],
             cells[head_id[c]].info.fanout
             ));
      if (gap_from[c] >= 0 && cycle - gap_from[c] > longint'(max_head_gap))
        max_head_gap = int'(cycle - gap_from[c]);
      mc_addr[head_id[c]] = mcast_head.head_addr[c];
      residue[c] = cells[head_id[c]].info.fanout;
      head_claimed[c] = 1'b0;
      head_wait[c] = 0;
      mc_heads++;
    end
  endtask

  // Order counts against the model, modulo their wrap
  task automatic check_order_counts(string where);
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (int'(u_buffer.u_order.enqueued[v]) != (a_model[v] % (1 << BARRIER_BITS)) ||
          int'(u_buffer.u_order.claimed[v]) != (c_model[v] % (1 << BARRIER_BITS)))
        fail($sformatf(
             "%s: VOQ %0d order counts %0d/%0d, model %0d/%0d",
             where,
             v,
             u_buffer.u_order.enqueued[v],
             u_buffer.u_order.claimed[v],
             a_model[v],
             c_model[v]
             ));
    end
  endtask

  // Matchings: plane A on ISSUE_PHASE_A, plane B on ISSUE_PHASE_B, from the
  // schedulable counts only
  task automatic drive_issue(phase_t next_phase);
    issue_in_t [NUM_PORTS-1:0] by_input;
    issue_out_t [NUM_PORTS-1:0] by_output;
    int candidates[$];
    int voq;
    bit plane;
    if (mcast_sched_on) begin
      drive_mcast_sched(next_phase);
      return;
    end
    // Other inputs' traffic is random, but no output reads this input unless
    // the model issues a multicast cell of it below
    for (int p = 0; p < NUM_PORTS; p++) begin
      by_input[p]  = issue_in_t'(next_random(rng));
      by_output[p] = issue_out_t'(next_random(rng));
      if (by_output[p].src == port_t'(PORT)) by_output[p].valid = 1'b0;
    end
    by_input[PORT].valid = 1'b0;
    issue.valid <= 1'b0;
    issue.by_input <= by_input;
    issue.by_output <= by_output;
    if (in_reset || (next_phase != ISSUE_PHASE_A && next_phase != ISSUE_PHASE_B)) return;
    plane = next_phase == ISSUE_PHASE_B;
    issue.valid <= 1'b1;
    issue.plane <= plane;
    if (forced_voq >= 0) begin
      if (sched[forced_voq] == 0) return;
      voq = forced_voq;
      forced_voq = -1;
      forced_cycle = cycle;
      forced_id = voq_cells[voq][0];
    end else if (!profile.issue || !chance(profile.issue_percent)) begin
      return;
    end else if (profile.issue_focus >= 0 && sched[profile.issue_focus] > 0) begin
      voq = profile.issue_focus;
    end else begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (sched[v] > 0 && !masked_outputs[v/NUM_CLASSES]) candidates.push_back(v);
      end
      if (candidates.size() == 0) return;
      voq = candidates[below(candidates.size())];
    end
    by_input[PORT].valid  = 1'b1;
    by_input[PORT].dest   = port_t'(voq / NUM_CLASSES);
    by_input[PORT].tclass = class_t'(voq % NUM_CLASSES);
    by_input[PORT].mcast  = 1'b0;
    issue.by_input <= by_input;
    issue_cell(voq, plane, cycle);
  endtask

  task automatic issue_cell(int voq, bit plane, longint issue_cycle);
    int unsigned  id;
    expect_beat_t item;
    if (voq_cells[voq].size() == 0) fail($sformatf("model queue %0d empty at issue", voq));
    // The ordinary count goes first, as in request aggregation
    if (sched[voq] > 0) begin
      sched[voq]--;
    end else if (cond[voq] > 0) begin
      cond[voq]--;
      cond_issues++;
    end else begin
      fail($sformatf("VOQ %0d issued with no counted cell", voq));
    end
    id = voq_cells[voq].pop_front();
    deliver(id, voq % NUM_CLASSES, port_mask_t'(1) << (voq / NUM_CLASSES));
    cells[id].state = CELL_ISSUED;
    record(EV_ISSUE, id, cells[id].info.tclass, queue_t'(voq), cells[id].info.lossless);
    for (int b = 0; b < BEATS; b++) begin
      item.cycle = issue_cycle + longint'(IB_RD_LAT) + longint'(b);
      item.id = id;
      item.beat = b;
      item.corrupt = 1'b0;
      expect_plane[plane].push_back(item);
    end
    if (voq == last_issue_voq) same_voq_streak++;
    else same_voq_streak = 1;
    last_issue_voq = voq;
    if (same_voq_streak > max_streak) max_streak = same_voq_streak;
  endtask

  // Checks of one cycle
  task automatic check_verdict();
    int unsigned id;
    bit expect_verdict;
    bit expect_killed;
    expect_verdict = 1'b0;
    expect_killed  = 1'b0;
    while (sop_order.size() > 0 && cells[sop_order[0]].sop_cycle < cycle - 3)
      void'(sop_order.pop_front());
    if (sop_order.size() > 0 && cells[sop_order[0]].sop_cycle == cycle - 3) begin
      id = sop_order.pop_front();
      expect_verdict = cells[id].state == CELL_RECEIVING;
      expect_killed  = cells[id].state == CELL_KILLED;
    end
    if (admit.verdict_valid !== expect_verdict)
      fail("verdict not three cycles after the first beat");

    // Events follow the verdict by one cycle. The buffer never sees the
    // verdict on a cell killed before it, so only its drop event tells.
    if (last_killed_valid) begin
      check_killed_verdict();
    end else begin
      if (events.admission.congestion_drop !== (last_verdict_valid && !last_verdict_admit && !last_verdict_lossless))
        fail("congestion drop event does not match the verdict");
      if (events.admission.protocol_err !== (last_verdict_valid && !last_verdict_admit && last_verdict_lossless))
        fail("protocol error event does not match the verdict");
    end
    if ((events.admission.congestion_drop || events.admission.protocol_err) && events.admission.drop_class !== last_verdict_class)
      fail("drop event class");
    if (events.admission.quarantine_drop !== 1'b0) fail("quarantine drop without quarantine");
    last_verdict_valid = admit.verdict_valid;
    last_verdict_admit = admit.verdict_admit;
    last_killed_valid  = expect_killed;
    if (!expect_verdict && !expect_killed) return;
    last_verdict_lossless = cells[id].info.lossless;
    last_verdict_class = cells[id].info.tclass;
    if (expect_killed) begin
      last_killed_id = id;
      return;
    end

    if (admit.verdict_admit) begin
      cells[id].state = CELL_ADMITTED;
      cells_admitted++;
      record(EV_ADMIT, id, cells[id].info.tclass, cells[id].queue_index, cells[id].info.lossless);
    end else begin
      cells[id].state = CELL_REFUSED;
      cells[id].refused = 1'b1;
      cells_refused++;
      if (cells[id].info.lossless) protocol_errors++;
      else congestion_drops++;
      cell_ended(id);
    end
    decision_checks.push_back(id);
  endtask

  // A cell killed one or two cycles after its first beat is still counted
  // when refused. It returned its credit at the abort and is never stored, so
  // an admit leaves the model as it is.
  task automatic check_killed_verdict();
    int unsigned id;
    longint distance;
    bit refused;
    id = last_killed_id;
    distance = cells[id].kill_cycle - cells[id].sop_cycle;
    if (distance < 1 || distance > 2)
      fail($sformatf("cell %0d killed %0d cycles after its first beat without a verdict", id,
                     distance));
    refused = events.admission.congestion_drop || events.admission.protocol_err;
    if (refused && events.admission.protocol_err !== cells[id].info.lossless)
      fail($sformatf("cell %0d killed before its verdict: wrong drop event", id));
    if (events.admission.congestion_drop && events.admission.protocol_err)
      fail($sformatf("cell %0d killed before its verdict: two drop events", id));
    cells[id].refused = refused;
    if (refused) begin
      killed_refusals[distance]++;
      if (cells[id].info.lossless) protocol_errors++;
      else congestion_drops++;
    end else begin
      killed_admits++;
    end
    decision_checks.push_back(id);
  endtask

  task automatic check_driven();
    // Abort of the cell in progress
    if (drove_abort) begin
      int unsigned id;
      id = drove_abort_id;
      cells_aborted++;
      aborted_sop_phase = cells[id].sop_phase;
      cells[id].kill_cycle = cycle;
      case (cells[id].state)
        CELL_RECEIVING: begin
          cells[id].state = CELL_KILLED;
          cell_ended(id);
        end
        CELL_ADMITTED: begin
          cells[id].state = CELL_KILLED;
          record(EV_RELEASE, id, cells[id].info.tclass, cells[id].queue_index,
                 cells[id].info.lossless);
          cell_ended(id);
        end
        default: ;
      endcase
    end
    if (drove_sop) begin
      cells[drove_sop_id].sop_cycle = cycle;
      cells[drove_sop_id].sop_phase = phase;
      sop_order.push_back(drove_sop_id);
      cells_sent++;
    end
    // The last beat: an admitted cell joins its queue
    if (drove_beat && drove_beat_index == BEATS - 1) begin
      int unsigned id;
      id = drove_beat_id;
      cells[id].eop_cycle = cycle;
      if (cells[id].state == CELL_ADMITTED) begin
        cells[id].state = CELL_QUEUED;
        voq_cells[cells[id].queue_index].push_back(id);
        record(EV_COMMIT, id, cells[id].info.tclass, cells[id].queue_index,
               cells[id].info.lossless);
        commit_order.push_back(id);
        if (cells[id].info.mcast) begin
          drops_expected[cells[id].info.tclass] += $countones(
              cells[id].data[0][HDR_FANOUT_LSB+:NUM_PORTS] & ~cells[id].info.fanout
          );
          for (int j = 0; j < NUM_PORTS; j++) begin
            int v;
            if (!cells[id].info.fanout[j]) continue;
            v = int'(voq_index(port_t'(j), cells[id].info.tclass));
            a_model[v]++;
            expect_order[v].push_back(id);
          end
          mc_reads_left[id] = 0;
          mc_left_head[id]  = 1'b0;
        end else begin
          barrier_of[id] = a_model[cells[id].queue_index];
          expect_order[cells[id].queue_index].push_back(id);
        end
      end else if (cells[id].state == CELL_RECEIVING) begin
        fail($sformatf("cell %0d ended before its verdict", id));
      end
    end
    if (drove_abort && drove_sop) aborts_with_sop++;
    if (drove_abort && drove_drop) aborts_with_drop++;
    if (drove_drop) begin
      drop_credits++;
      if (vc_needs_credit(drove_drop_vc) && port_up) credits_expected[drove_drop_vc]++;
    end
  endtask

  task automatic check_events();
    if (events.admission.rx_cell) begin
      int unsigned id;
      if (commit_order.size() == 0) fail("rx_cell event without an admitted cell");
      id = commit_order.pop_front();
      if (events.admission.rx_class !== cells[id].info.tclass) fail("rx_cell class");
      if (cycle - cells[id].eop_cycle > 8) fail($sformatf("cell %0d committed late", id));
    end
    if (events.buffer.ecc_corrected) ecc_corrected_seen++;
    if (events.buffer.ecc_uncorrected) ecc_uncorrected_seen++;
    if (events.buffer.ptr_corrected) ptr_corrected_seen++;
    if (events.buffer.ptr_uncorrected) ptr_uncorrected_seen++;
  endtask

  task automatic check_counts();
    if (count.inc_valid) begin
      int v;
      v = int'(count.inc_voq);
      if (v >= NUM_VOQ) fail("count increment for a queue that does not exist");
      // Request aggregation holds a flushed column at zero. Increments queued
      // before the flush began may still arrive in its first few cycles.
      if (flush_mask[v/NUM_CLASSES] || flush_mask[PORT]) begin
        if (cycle > flush_start + 6 && !flush_mask[PORT])
          fail($sformatf("count increment for VOQ %0d during its flush", v));
        return;
      end
      sched[v]++;
      incs_seen[v]++;
      if (sched[v] + cond[v] > SCHED_COUNT_MAX)
        fail($sformatf("schedulable count of VOQ %0d above %0d", v, SCHED_COUNT_MAX));
      if (sched[v] + cond[v] > len_model[v])
        fail($sformatf(
             "schedulable count of VOQ %0d is %0d with %0d cells", v, sched[v], len_model[v]));
      if (sched[v] + cond[v] > releasable(v))
        fail($sformatf(
             "VOQ %0d released a cell behind an unclaimed multicast cell (count %0d, %0d releasable)",
             v,
             sched[v],
             releasable(
                 v
             )
             ));
    end
    if (count.cond_inc_valid) begin
      int v;
      v = int'(count.cond_inc_voq);
      if (v >= NUM_VOQ) fail("conditional increment for a queue that does not exist");
      if (count.inc_valid) fail("ordinary and conditional increments in one cycle");
      if (flush_mask[v/NUM_CLASSES] || flush_mask[PORT]) begin
        if (cycle > flush_start + 6 && !flush_mask[PORT])
          fail($sformatf("conditional increment for VOQ %0d during its flush", v));
        return;
      end
      cond[v]++;
      cond_incs_seen[v]++;
      if (sched[v] + cond[v] > SCHED_COUNT_MAX)
        fail($sformatf("counts of VOQ %0d above %0d", v, SCHED_COUNT_MAX));
      if (sched[v] + cond[v] > len_model[v])
        fail($sformatf(
             "counts of VOQ %0d are %0d and %0d with %0d cells", v, sched[v], cond[v], len_model[v]));
      if (sched[v] + cond[v] > cond_releasable(v))
        fail($sformatf(
             "VOQ %0d released conditionally a cell two claims short (counts %0d and %0d, %0d in reach)",
             v,
             sched[v],
             cond[v],
             cond_releasable(
                 v
             )
             ));
    end
    if (count.cond_promote_valid) begin
      int v;
      v = int'(count.cond_promote_voq);
      if (count.inc_valid || count.cond_inc_valid || count.cond_clear_valid)
        fail("promote beside another count event");
      if (flush_mask[v/NUM_CLASSES] || flush_mask[PORT]) return;
      sched[v] += cond[v];
      cond[v] = 0;
      cond_promotes++;
      if (sched[v] > releasable(v))
        fail($sformatf("VOQ %0d promoted before the claim (count %0d, %0d releasable)", v, sched[v],
                       releasable(v)));
    end
    if (count.cond_clear_valid) begin
      int v;
      v = int'(count.cond_clear_voq);
      if (count.inc_valid || count.cond_inc_valid) fail("clear beside an increment");
      cond[v] = 0;
      cond_clears++;
    end
  endtask

  task automatic check_readout();
    for (int p = 0; p < 2; p++) begin
      xbar_beat_t beat;
      beat = readout.beat[p];
      if (expect_plane[p].size() > 0 && expect_plane[p][0].cycle < cycle)
        fail($sformatf("plane %0d read-out missed", p));
      if (expect_plane[p].size() > 0 && expect_plane[p][0].cycle == cycle) begin
        expect_beat_t item;
        cell_t record_of;
        item = expect_plane[p].pop_front();
        record_of = cells[item.id];
        if (beat.valid !== 1'b1)
          fail($sformatf("plane %0d beat %0d of cell %0d missing", p, item.beat, item.id));
        if (beat.sop !== (item.beat == 0) || beat.eop !== (item.beat == BEATS - 1))
          fail("read-out framing");
        if (beat.tclass !== record_of.info.tclass || beat.mcast !== record_of.info.mcast)
          fail("read-out class");
        if (corrupt_cell == int'(item.id) && corrupt_double_beat == int'(item.beat)) begin
          if (beat.poison !== 1'b1) fail("double-bit error not flagged as poison");
        end else begin
          if (beat.poison !== 1'b0)
            fail($sformatf("plane %0d beat %0d of cell %0d poisoned", p, item.beat, item.id));
          if (beat.data !== record_of.data[item.beat])
            fail($sformatf("plane %0d beat %0d of cell %0d data", p, item.beat, item.id));
        end
        if (item.beat == BEATS - 1 && record_of.info.mcast) begin
          cells_read++;
          mc_reads_left[item.id]--;
          if (mc_reads_left[item.id] == 0 && mc_left_head[item.id]) mcast_cell_done(item.id);
        end else if (item.beat == BEATS - 1) begin
          cells_read++;
          cells[item.id].state = CELL_DONE;
          record(EV_FREE, item.id, record_of.info.tclass, record_of.queue_index,
                 record_of.info.lossless);
          cell_ended(item.id);
          cells.delete(item.id);
        end
      end else if (beat.valid !== 1'b0) begin
        fail($sformatf("plane %0d beat without a matching", p));
      end
    end
  endtask

  task automatic check_credits();
    if (rx_credit_valid) begin
      if (!port_up) fail("credit while port_up is low");
      credits_received[rx_credit_vc]++;
      balance[rx_credit_vc]++;
      if (credits_received[rx_credit_vc] > credits_expected[rx_credit_vc])
        fail($sformatf(
             "class %0d credit %0d not owed (%0d owed)",
             rx_credit_vc,
             credits_received[rx_credit_vc],
             credits_expected[rx_credit_vc]
             ));
    end
  endtask

  task automatic run_decision_checks();
    while (decision_checks.size() > 0 && cells.exists(
        decision_checks[0]
    ) && cells[decision_checks[0]].sop_cycle + longint'(WINDOW) < cycle) begin
      int unsigned id;
      id = decision_checks.pop_front();
      check_decision(id);
      if (cells[id].state == CELL_REFUSED && cells[id].eop_cycle >= 0) cells.delete(id);
    end
    while (decision_checks.size() > 0 && !cells.exists(
        decision_checks[0]
    ))
      void'(decision_checks.pop_front());
    while (history.size() > 0 && history[0].cycle < cycle - longint'(HISTORY_CYCLES))
      void'(history.pop_front());
    if (stored_cells() > max_stored) max_stored = stored_cells();
  endtask

  // One clock edge: check the cycle that ended, then drive the next one
  // Flush checks of one cycle: drained cells against the model's queue heads,
  // their frees and credits, counted drops, and the re-initialization
  task automatic check_flush();
    if (u_buffer.u_queue.s1_valid === 1'b1 && u_buffer.u_queue.s1_drain === 1'b1) begin
      int v;
      int unsigned id;
      v = int'(u_buffer.u_queue.s1_voq);
      if (!flush_mask[v/NUM_CLASSES] || v / NUM_CLASSES == int'(PORT))
        fail($sformatf("drain of VOQ %0d outside a flushed column", v));
      if (voq_cells[v].size() == 0) fail($sformatf("drain of empty model queue %0d", v));
      id = voq_cells[v].pop_front();
      // A drained cell is never delivered, even where an older multicast
      // cell that still names the output is ahead of it
      foreach (expect_order[v][k]) begin
        if (expect_order[v][k] == id) begin
          expect_order[v].delete(k);
          break;
        end
      end
      cells[id].state = CELL_ISSUED;
      record(EV_ISSUE, id, cells[id].info.tclass, queue_t'(v), cells[id].info.lossless);
      drops_expected[v%NUM_CLASSES]++;
      drain_pipe.push_back(id);
      cells_drained++;
    end
    if (u_buffer.u_flush.drain_valid === 1'b1 && issue.valid === 1'b1
        && issue.by_input[PORT].valid === 1'b1 && issue.by_input[PORT].mcast !== 1'b1)
      fail("drain in a cycle with a unicast issue for this input");
    if (u_buffer.u_flush.drain_valid === 1'b1 && issue.valid === 1'b1
        && issue.by_input[PORT].valid === 1'b1 && issue.by_input[PORT].mcast === 1'b1)
      drain_beside_mcast++;
    if (u_buffer.u_flush.drain_valid === 1'b1 && u_buffer.u_queue.s2_valid === 1'b1
        && u_buffer.u_queue.s2_drain !== 1'b1)
      drain_beside_issue++;
    if (u_buffer.drain_free_valid === 1'b1) begin
      int unsigned id;
      if (drain_pipe.size() == 0) fail("drain free without a drained cell");
      id = drain_pipe.pop_front();
      if (u_buffer.drain_free_class !== cells[id].info.tclass) fail("drain free class");
      if (u_buffer.readout_free_valid === 1'b1) fail("drain free beside a read-out free");
      cells[id].state = CELL_DONE;
      record(EV_FREE, id, cells[id].info.tclass, cells[id].queue_index, cells[id].info.lossless);
      cell_ended(id);
      cells.delete(id);
    end
    if (events.buffer.flush_count !== '0)
      drops_seen[events.buffer.flush_class] += int'(events.buffer.flush_count);
    if (buffer_reinit === 1'b1) begin
      reinits_seen++;
      reinit_cycle = cycle;
      reinit_cells = 0;
      foreach (voq_cells[q]) reinit_cells += voq_cells[q].size();
      if (!flush_mask[PORT]) fail("re-initialization without a flush of this port");
      if (port_up) fail("re-initialization while port_up is high");
      // A multicast cell with no output left had each lost copy counted
      // during its arrival
      for (int q = 0; q < NUM_QUEUES; q++) begin
        foreach (voq_cells[q][k]) begin
          int unsigned id;
          id = voq_cells[q][k];
          if (!cells[id].info.mcast || cells[id].info.fanout != '0)
            drops_expected[cells[id].info.tclass]++;
          cells.delete(id);
        end
      end
      model_reset();
    end
  endtask

  // Raise the flush of the given ports with the model's masks, and wait for
  // every done bit
  task automatic flush_ports(port_mask_t ports, int unsigned limit);
    int unsigned waited;
    flush_mask = ports;
    flush_start = cycle;
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (ports[j]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          sched[int'(voq_index(port_t'(j), class_t'(c)))] = 0;
          cond[int'(voq_index(port_t'(j), class_t'(c)))]  = 0;
        end
      end
    end
    if (ports[PORT]) begin
      foreach (sched[v]) sched[v] = 0;
      foreach (cond[v]) cond[v] = 0;
    end
    flush.request <= ports;
    waited = 0;
    while ((flush.buffer_done & ports) != ports) begin
      if ((flush.buffer_done & ~ports) != '0) fail("done for a port not flushed");
      if (waited++ > limit) fail($sformatf("flush not done after %0d cycles", limit));
      @(posedge clk);
    end
  endtask

  task automatic end_flush();
    int unsigned waited;
    flush.request <= '0;
    waited = 0;
    @(posedge clk);
    while (flush.buffer_done != '0) begin
      if (waited++ > 4) fail("done held after the request fell");
      @(posedge clk);
    end
    flush_mask = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (drops_seen[c] != drops_expected[c])
        fail($sformatf("class %0d flush drops %0d, expected %0d", c, drops_seen[c],
                       drops_expected[c]));
    end
  endtask

  task automatic edge_step();
    phase_t next_phase;
    bit     was_running;
    was_running = rst_n === 1'b1;
    if (was_running) begin
      check_verdict();
      check_driven();
      check_events();
      check_counts();
      check_readout();
      check_heads();
      check_flush();
      if (u_buffer.u_queue.link_bypass && u_buffer.walk_read_grant) walk_bypasses++;
      if ((u_buffer.u_order.walk_grant & u_buffer.u_order.cond_ready & u_buffer.u_order.advance_now
           & ~u_buffer.u_order.ready) != '0)
        claim_cycle_steps++;
      if ((u_buffer.u_order.moving_cond & u_buffer.u_order.advance_now) != '0) claims_in_step++;
      if (u_buffer.walk_read_valid && !u_buffer.walk_read_grant) walker_holds++;
      check_credits();
      run_decision_checks();
    end
    cycle++;
    if (reset_left > 0) begin
      if (!in_reset) begin
        set_port_up(1'b0);
        model_reset();
        drv_active = 1'b0;
      end
      rst_n <= 1'b0;
      in_reset = 1'b1;
      reset_left--;
    end else begin
      // Flush drops still to be counted when the reset came are lost with it
      if (in_reset) begin
        reset_end_cycle = cycle;
        foreach (drops_expected[c]) drops_expected[c] = drops_seen[c];
      end
      rst_n <= 1'b1;
      in_reset = 1'b0;
    end
    next_phase  = was_running ? phase + 1'b1 : '0;
    drive_phase = next_phase;
    drive_cells();
    drive_drop_credit();
    drive_issue(next_phase);
    drive_residue();
  endtask

  // The scheduler's residues as the model holds them, for heads it has taken.
  // The multicast scheduler drops a claimed output from the residue in the
  // cycle the claim reaches the buffer. With residue_lag the drop comes one
  // cycle later, which the order unit must also take.
  task automatic drive_residue();
    port_mask_t [NUM_CLASSES-1:0] shown;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      shown[c] = '0;
      if (residue_shown && head_id[c] >= 0) begin
        // The late part of a split claim is still to be presented
        shown[c] = residue[c] | ((late_claim && late_class == c) ? late_outputs : '0);
      end
    end
    mcast_head.head_residue <= residue_lag ? residue_last : shown;
    residue_last = shown;
  endtask

  // Wait with no traffic until every count has settled, then compare
  task automatic settle(string where);
    profile_t saved;
    int unsigned waited;
    saved = profile;
    profile.send = 0;
    profile.issue = 0;
    while (drv_active) @(posedge clk);
    repeat (40) @(posedge clk);
    waited = 0;
    while (waited < 3000) begin
      bit done;
      done = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (credits_received[c] != credits_expected[c]) done = 1'b0;
      end
      if (done) break;
      @(posedge clk);
      waited++;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (credits_received[c] != credits_expected[c])
        fail($sformatf(
             "%s: class %0d credits %0d returned, %0d owed",
             where,
             c,
             credits_received[c],
             credits_expected[c]
             ));
    end
    for (int v = 0; v < NUM_VOQ; v++) begin
      int want;
      int want_cond;
      int c;
      int j;
      want = (releasable(v) < SCHED_COUNT_MAX) ? releasable(v) : SCHED_COUNT_MAX;
      if (sched[v] != want)
        fail($sformatf("%s: VOQ %0d count %0d, length %0d", where, v, sched[v], len_model[v]));

      // At rest a group holds every cell one claim short while the head
      // still shows the output, up to the count limit
      c = v % NUM_CLASSES;
      j = v / NUM_CLASSES;
      want_cond = 0;
      if (residue_shown && head_id[c] >= 0 && residue[c][j] && releasable(v) < SCHED_COUNT_MAX) begin
        want_cond = cond_releasable(v) - releasable(v);
        if (want_cond > SCHED_COUNT_MAX - releasable(v)) want_cond = SCHED_COUNT_MAX - releasable(v);
      end
      if (cond[v] != want_cond)
        fail($sformatf("%s: VOQ %0d conditional count %0d, expected %0d", where, v, cond[v],
                       want_cond));
    end
    if (commit_order.size() != 0)
      fail($sformatf("%s: %0d commits not reported", where, commit_order.size()));
    check_owner_tags(where);
    check_order_counts(where);
    profile = saved;
  endtask

  // Owner tags read through the RAM model: below the bump counter every valid
  // tag is a queued cell of its queue
  task automatic check_owner_tags(string where);
`ifndef MCQ_ASAP7_MACROS
    int tag_count[NUM_QUEUES];
    int unsigned bump;
    bump = int'(u_buffer.u_alloc.bump);
    foreach (tag_count[q]) tag_count[q] = 0;
    for (int a = 0; a < IB_CELLS; a++) begin
      mcq_ingress_buffer_pkg::owner_tag_t tag;
      if (a >= bump) break;
      tag = u_buffer.u_queue.u_owner_tag.g_model.memory[a];
      if (!tag.valid) continue;
      if (int'(tag.queue_index) >= NUM_QUEUES)
        fail($sformatf("%s: address %0d tagged for queue %0d", where, a, tag.queue_index));
      tag_count[tag.queue_index]++;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (tag_count[q] != len_model[q])
        fail($sformatf(
             "%s: %0d buffers tagged for queue %0d of %0d cells",
             where,
             tag_count[q],
             q,
             len_model[q]
             ));
    end
`endif
  endtask

  // Issue until every unicast queue is empty
  task automatic drain(string where);
    profile_t saved;
    int unsigned waited;
    saved = profile;
    profile.send = 0;
    profile.issue = 1;
    profile.issue_percent = 100;
    profile.issue_focus = -1;
    waited = 0;
    forever begin
      int left;
      left = 0;
      for (int q = 0; q < NUM_QUEUES; q++) left += len_model[q];
      left += planned.size();
      if (left == 0 && !drv_active) break;
      if (waited++ > 20000)
        fail($sformatf("%s: queues did not drain (%0d cells left)", where, left));
      @(posedge clk);
    end
    profile.issue = 0;
    repeat (12) @(posedge clk);
    profile = saved;
    settle(where);
  endtask

  task automatic run_for(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic profile_t quiet_profile();
    profile_t p;
    p.send = 0;
    p.idle_percent = 0;
    p.gap_percent = 0;
    p.abort_percent = 0;
    p.mcast_percent = 0;
    p.drop_credit_percent = 0;
    p.overrun_percent = 0;
    p.issue = 0;
    p.issue_percent = 100;
    p.dest_focus = -1;
    p.class_focus = -1;
    p.issue_focus = -1;
    p.sweep = 0;
    p.remove_percent = 0;
    p.mcast_issue_percent = 50;
    p.narrow_percent = 0;
    return p;
  endfunction

  function automatic void default_classes();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c] = '0;
      class_cfg[c].lossless = 1'b0;
      class_cfg[c].alpha_exp = 4'sd0;
      class_cfg[c].beta_exp = 4'sd1;
      class_cfg[c].ll_credits = IB_COUNT_W'(64);
    end
    class_enable = '1;
  endfunction

  // Core reset of the given length, taken at the next edge
  task automatic core_reset(int unsigned cycles);
    reset_left = cycles;
    @(posedge clk);
    while (reset_left > 0 || in_reset) @(posedge clk);
  endtask

  function automatic void model_reset();
    foreach (voq_cells[q]) voq_cells[q].delete();
    foreach (len_model[q]) len_model[q] = 0;
    foreach (admitted_len[q]) admitted_len[q] = 0;
    foreach (sched[v]) sched[v] = 0;
    foreach (cond[v]) cond[v] = 0;
    foreach (occ_model[c]) occ_model[c] = 0;
    lossy_model = 0;
    lost_model  = 0;
    history.delete();
    sop_order.delete();
    commit_order.delete();
    decision_checks.delete();
    expect_plane[0].delete();
    expect_plane[1].delete();
    cells.delete();
    planned.delete();
    foreach (holds[v]) holds[v] = 0;
    foreach (a_model[v]) a_model[v] = 0;
    foreach (c_model[v]) c_model[v] = 0;
    foreach (expect_order[v]) expect_order[v].delete();
    foreach (head_id[c]) head_id[c] = -1;
    foreach (advance_at[c]) advance_at[c] = -1;
    foreach (gap_from[c]) gap_from[c] = -1;
    foreach (head_wait[c]) head_wait[c] = 0;
    foreach (residue[c]) residue[c] = '0;
    foreach (head_claimed[c]) head_claimed[c] = 1'b0;
    mc_reads_left.delete();
    mc_left_head.delete();
    mc_addr.delete();
    barrier_of.delete();
    late_claim = 1'b0;
    force_claim_class = -1;
    last_verdict_valid = 1'b0;
    last_killed_valid = 1'b0;
    idle_left = 0;
  endfunction

  // Test bodies
  // Wait for the directed matching to be driven
  task automatic issue_one(int voq);
    forced_voq = voq;
    while (forced_voq >= 0) @(posedge clk);
  endtask

  // Flip bits of a bank word in the cycle it reaches the decoder
  task automatic corrupt_bank(int bank, longint at_cycle, logic [BEAT_CODE_W-1:0] mask);
    @(negedge clk);
    while (cycle < at_cycle) @(negedge clk);
    case (bank)
      0: begin
        forced_word = u_buffer.g_bank[0].bank_rdata ^ mask;
        force u_buffer.g_bank[0].bank_rdata = forced_word;
        @(negedge clk);
        release u_buffer.g_bank[0].bank_rdata;
      end
      1: begin
        forced_word = u_buffer.g_bank[1].bank_rdata ^ mask;
        force u_buffer.g_bank[1].bank_rdata = forced_word;
        @(negedge clk);
        release u_buffer.g_bank[1].bank_rdata;
      end
      2: begin
        forced_word = u_buffer.g_bank[2].bank_rdata ^ mask;
        force u_buffer.g_bank[2].bank_rdata = forced_word;
        @(negedge clk);
        release u_buffer.g_bank[2].bank_rdata;
      end
      default: begin
        forced_word = u_buffer.g_bank[3].bank_rdata ^ mask;
        force u_buffer.g_bank[3].bank_rdata = forced_word;
        @(negedge clk);
        release u_buffer.g_bank[3].bank_rdata;
      end
    endcase
  endtask

  task automatic corrupt_link(longint at_cycle, logic [PTR_CODE_W-1:0] mask);
    @(negedge clk);
    while (cycle < at_cycle) @(negedge clk);
    forced_link = u_buffer.u_queue.link_ram_word ^ LINK_W'(mask);
    force u_buffer.u_queue.link_ram_word = forced_link;
    @(negedge clk);
    release u_buffer.u_queue.link_ram_word;
  endtask

  // The next free-list entry read ahead by the allocator
  task automatic corrupt_free_list(logic [PTR_CODE_W-1:0] mask, bit lost);
    int unsigned waited;
    waited = 0;
    forever begin
      @(negedge clk);
      if (u_buffer.u_alloc.read_inflight) break;
      if (waited++ > 5000) fail("no free-list read to corrupt");
    end
    forced_pointer = u_buffer.u_alloc.read_code ^ mask;
    force u_buffer.u_alloc.read_code = forced_pointer;
    if (lost) record(EV_LOST, 0, '0, '0, 1'b1);
    @(negedge clk);
    release u_buffer.u_alloc.read_code;
  endtask

  function automatic logic [BEAT_CODE_W-1:0] lane_bits(int lane, int first, int second);
    logic [BEAT_CODE_W-1:0] mask;
    mask = '0;
    mask[lane*LANE_CODE_W+first] = 1'b1;
    if (second >= 0) mask[lane*LANE_CODE_W+second] = 1'b1;
    return mask;
  endfunction

  task automatic expect_event(ref int unsigned seen, input int unsigned want, input string what);
    repeat (16) @(posedge clk);
    if (seen != want) fail($sformatf("%s events %0d, expected %0d", what, seen, want));
  endtask

  task automatic send_cells(int unsigned cell_count, int dest, int tclass);
    profile_t saved;
    int unsigned target;
    saved = profile;
    profile.send = 1;
    profile.dest_focus = dest;
    profile.class_focus = tclass;
    target = cells_sent + cell_count;
    while (cells_sent < target) @(posedge clk);
    profile = saved;
    profile.send = 0;
    while (drv_active) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  // Fill the buffer with no matchings until admission refuses, then check the
  // stored total against the pool
  task automatic fill(string where, int unsigned extra);
    profile_t saved;
    int unsigned refused_before;
    saved = profile;
    profile.send = 1;
    profile.issue = 0;
    refused_before = cells_refused;
    while (cells_refused < refused_before + extra) @(posedge clk);
    profile.send = 0;
    while (drv_active) @(posedge clk);
    repeat (8) @(posedge clk);
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (len_model[v] == 0 && profile.dest_focus < 0 && profile.class_focus < 0)
        fail($sformatf("%s: VOQ %0d empty in a full buffer", where, v));
    end
    $display("%s: %0d cells stored, pool %0d, lost %0d", where, stored_cells(), pool_model(),
             lost_model);
    profile = saved;
  endtask

  task automatic test_random();
    class_cfg[0].alpha_exp  = -4'sd1;
    class_cfg[0].beta_exp   = 4'sd0;
    class_cfg[1].alpha_exp  = 4'sd1;
    class_cfg[1].beta_exp   = 4'sd2;
    class_cfg[2].alpha_exp  = -4'sd3;
    class_cfg[2].beta_exp   = -4'sd1;
    class_cfg[3].alpha_exp  = 4'sd7;
    class_cfg[3].beta_exp   = -4'sd8;
    class_cfg[4].alpha_exp  = 4'sd2;
    class_cfg[4].beta_exp   = 4'sd0;
    class_cfg[5].alpha_exp  = -4'sd2;
    class_cfg[5].beta_exp   = 4'sd1;
    class_cfg[6].lossless   = 1'b1;
    class_cfg[6].ll_credits = IB_COUNT_W'(48);
    class_cfg[7].lossless   = 1'b1;
    class_cfg[7].ll_credits = IB_COUNT_W'(24);
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");

    profile.send = 1;
    profile.issue = 1;
    profile.idle_percent = 20;
    profile.gap_percent = 8;
    profile.abort_percent = 3;
    profile.mcast_percent = 1;
    profile.drop_credit_percent = 2;
    profile.overrun_percent = 2;
    mcast_sched_on = 1'b1;

    // Full rate: one cell per slot in, two matchings per slot out
    profile.issue_percent = 100;
    run_for(run_cycles / 4);
    settle("full rate");

    // Congestion: matchings too slow, so queues and classes hit their thresholds
    profile.idle_percent = 0;
    profile.issue_percent = 20;
    profile.overrun_percent = 50;
    run_for(run_cycles / 4);
    settle("congested");
    profile.overrun_percent = 2;

    // Core reset in mid-traffic, with a first beat in the first cycle after it
    profile.issue_percent   = 60;
    for (int k = 0; k < 3; k++) begin
      run_for(200 + below(100));
      core_reset(1 + below(4));
      set_port_up(1'b1);
    end
    run_for(run_cycles / 4);
    settle("after reset");

    profile.idle_percent  = 10;
    profile.issue_percent = 100;
    run_for(run_cycles / 4);
    drain("end");

    if (congestion_drops == 0 || protocol_errors == 0 || cells_aborted == 0 || drop_credits == 0
        || sops_after_reset < 1)
      fail("a stimulus class was not exercised");
  endtask

  task automatic test_same_voq();
    int voq;
    class_cfg[0].alpha_exp = 4'sd7;
    class_cfg[0].beta_exp  = 4'sd7;
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    voq = int'(voq_index(port_t'(1), class_t'(0)));

    // Build a long queue, then take it in every matching while cells keep coming
    send_cells(400, 1, 0);
    profile.dest_focus = 1;
    profile.class_focus = 0;
    profile.idle_percent = 0;
    profile.send = 1;
    profile.issue = 1;
    profile.issue_percent = 100;
    profile.issue_focus = voq;
    run_for(run_cycles / 2);
    settle("one queue");

    // Mixed with other queues
    profile.dest_focus = -1;
    profile.class_focus = -1;
    profile.abort_percent = 5;
    profile.gap_percent = 10;
    run_for(run_cycles / 2);
    drain("end");
    if (max_streak < 600)
      fail($sformatf("longest run on one queue only %0d matchings", max_streak));
  endtask

  task automatic test_fill();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c].alpha_exp = 4'sd7;
      class_cfg[c].beta_exp  = 4'sd7;
    end
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");

    // Every queue holds cells and the pool is used up; twice, so the second
    // fill takes its addresses from the free list
    profile.sweep = 1;
    for (int round = 0; round < 2; round++) begin
      fill($sformatf("fill %0d", round), 40);
      if (stored_cells() != SHARED_CELLS)
        fail($sformatf("fill %0d stored %0d cells", round, stored_cells()));
      drain($sformatf("drain %0d", round));
    end
    profile.sweep = 0;

    // Lossless reserve beside the pool, then a sender that overruns its credits
    class_cfg[7].lossless = 1'b1;
    class_cfg[7].ll_credits = IB_COUNT_W'(600);
    class_cfg[6].lossless = 1'b1;
    class_cfg[6].ll_credits = IB_COUNT_W'(16);
    apply_config();
    set_port_up(1'b0);
    run_for(8);
    set_port_up(1'b1);
    settle("reserve advertisement");
    profile.class_focus = 7;
    send_cells(600, -1, 7);
    profile.class_focus = 6;
    send_cells(16, -1, 6);
    profile.class_focus = -1;
    for (int c = 0; c < 6; c++) begin
      profile.class_focus = c;
      fill($sformatf("pool with reserve, class %0d", c), 2);
    end
    profile.class_focus = -1;
    if (stored_cells() != SHARED_CELLS)
      fail($sformatf("pool and reserves stored %0d cells", stored_cells()));
    profile.overrun_percent = 100;
    profile.class_focus = 7;
    send_cells(20, -1, 7);
    profile.class_focus = -1;
    profile.overrun_percent = 0;
    if (protocol_errors < 20)
      fail($sformatf("only %0d protocol errors for 20 overrun cells", protocol_errors));
    drain("end");
  endtask

  // A lossless cell cut after beat 0, 1 or 2 with its first beat at every slot
  // phase, its abort alone or with the first beat of a lossy or lossless cell,
  // and with or without a drop credit of its class in the same cycle
  task automatic cut_cells(class_t cut_class, int followers[3]);
    int unsigned with_sop_before;
    int unsigned with_drop_before;
    int unsigned with_sop_want;
    int unsigned with_drop_want;
    with_sop_before  = aborts_with_sop;
    with_drop_before = aborts_with_drop;
    with_sop_want    = 0;
    with_drop_want   = 0;
    for (int p = 0; p < (1 << PHASE_W); p++) begin
      for (int cut = 1; cut < BEATS; cut++) begin
        foreach (followers[f]) begin
          for (int mode = 0; mode < 4; mode++) begin
            string where;
            where = $sformatf("cut after beat %0d at phase %0d, abort ", cut - 1, p);
            if (mode[0]) where = {where, "with"};
            else where = {where, "before"};
            where = {where, $sformatf(" the first beat of a class %0d cell", followers[f])};
            if (mode[1]) where = {where, ", drop credit in the abort cycle"};
            directed_class.push_back(int'(cut_class));
            directed_class.push_back(followers[f]);
            directed_abort.push_back(cut);
            directed_abort.push_back(0);
            directed_abort_sop = mode[0];
            directed_drop = mode[1];
            directed_phase = p;
            if (mode[0]) with_sop_want++;
            if (mode[1]) with_drop_want++;
            profile.send = 1;
            while (directed_class.size() > 0) @(posedge clk);
            profile.send = 0;
            while (drv_active) @(posedge clk);
            directed_drop = 1'b0;
            if (int'(aborted_sop_phase) != p)
              fail($sformatf("%s: first beat at phase %0d", where, aborted_sop_phase));
            drain(where);
          end
        end
      end
    end
    $display("cut cells: %0d aborts with a first beat, %0d with a drop credit",
             aborts_with_sop - with_sop_before, aborts_with_drop - with_drop_before);
    if (aborts_with_sop - with_sop_before != with_sop_want ||
        aborts_with_drop - with_drop_before != with_drop_want)
      fail($sformatf(
           "cut cells: %0d aborts with a first beat and %0d with a drop credit, %0d and %0d driven",
           aborts_with_sop - with_sop_before,
           aborts_with_drop - with_drop_before,
           with_sop_want,
           with_drop_want
           ));
  endtask

  task automatic test_credits();
    class_cfg[2].lossless = 1'b1;
    class_cfg[2].ll_credits = IB_COUNT_W'(100);
    class_cfg[5].lossless = 1'b1;
    class_cfg[5].ll_credits = IB_COUNT_W'(20);
    class_cfg[1].lossless = 1'b1;
    class_cfg[1].ll_credits = IB_COUNT_W'(30);
    class_enable[1] = 1'b0;
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    cut_cells(class_t'(2), '{0, 2, 5});

    profile.send = 1;
    profile.issue = 1;
    profile.issue_percent = 50;
    profile.abort_percent = 5;
    profile.drop_credit_percent = 5;
    profile.overrun_percent = 1;
    run_for(run_cycles / 2);
    settle("traffic");

    // Cells stored across a port_up low period owe nothing afterwards
    profile.issue = 0;
    run_for(200);
    profile.send = 0;
    settle("before port down");
    set_port_up(1'b0);
    run_for(50);
    set_port_up(1'b1);
    settle("readvertisement");
    drain("stale cells");

    profile.send  = 1;
    profile.issue = 1;
    run_for(run_cycles / 2);
    drain("end");
  endtask

  // Admission counts against the model
  task automatic check_admission_counts(string where);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (int'(u_admission.occupancy[c]) != occ_model[c])
        fail($sformatf("%s: class %0d holds %0d cells in admission, %0d in the model", where, c,
                       u_admission.occupancy[c], occ_model[c]));
    end
    if (int'(u_admission.lossy_stored) != lossy_model)
      fail($sformatf("%s: %0d lossy cells in admission, %0d in the model", where,
                     u_admission.lossy_stored, lossy_model));
  endtask

  // Cells of one class cut on beat 1 one to four cycles after their first
  // beat, each followed by a whole cell of the class, either after the abort
  // or with its first beat in the abort cycle
  task automatic abort_round(class_t cut_class, bit drain_each);
    for (int gap = 0; gap < 4; gap++) begin
      for (int with_sop = 0; with_sop < 2; with_sop++) begin
        string where;
        where = $sformatf("class %0d cut %0d cycles after its first beat, abort %s the next cell",
                          cut_class, gap + 1, (with_sop != 0) ? "with" : "before");
        directed_class.push_back(int'(cut_class));
        directed_class.push_back(int'(cut_class));
        directed_abort.push_back(1);
        directed_abort.push_back(0);
        directed_gap.push_back(gap);
        directed_gap.push_back(0);
        directed_abort_sop = with_sop != 0;
        profile.send = 1;
        while (directed_class.size() > 0) @(posedge clk);
        profile.send = 0;
        while (drv_active) @(posedge clk);
        repeat (8) @(posedge clk);
        if (drain_each) begin
          drain(where);
          check_admission_counts(where);
        end
      end
    end
  endtask

  // Verdicts on cells that a framing error ends before the verdict. Refused
  // ones are counted like any refusal, admitted ones are never stored, and
  // every one returns its credit once.
  task automatic test_early_abort();
    int unsigned congestion_before;
    int unsigned protocol_before;
    int unsigned refusals_before[BEATS];
    int unsigned admits_before;
    class_cfg[0].alpha_exp  = -4'sd8;
    class_cfg[7].lossless   = 1'b1;
    class_cfg[7].ll_credits = IB_COUNT_W'(4);
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    profile.dest_focus = 1;

    // Room in the queue and the reserve, so every cut cell is admitted
    admits_before = killed_admits;
    abort_round(class_t'(0), 1'b1);
    abort_round(class_t'(7), 1'b1);
    if (killed_admits - admits_before != 8)
      fail($sformatf("%0d cells admitted after an early abort, 8 driven",
                     killed_admits - admits_before));

    // The queue of class 0 at its limit of three cells and the reserve of
    // class 7 used up, so every cell is refused. The sender overruns its
    // credits from here on.
    profile.overrun_percent = 100;
    send_cells(3, 1, 0);
    send_cells(4, 1, 7);
    if (occ_model[0] != 3 || occ_model[7] != 4)
      fail($sformatf("%0d class 0 and %0d class 7 cells stored, 3 and 4 sent", occ_model[0],
                     occ_model[7]));
    congestion_before = congestion_drops;
    protocol_before = protocol_errors;
    refusals_before = killed_refusals;
    abort_round(class_t'(0), 1'b0);
    abort_round(class_t'(7), 1'b0);
    profile.overrun_percent = 0;
    settle("refused after an early abort");
    check_admission_counts("refused after an early abort");
    if (congestion_drops - congestion_before != 16 || protocol_errors - protocol_before != 16)
      fail($sformatf("%0d congestion drops and %0d protocol errors for 16 and 16 refused cells",
                     congestion_drops - congestion_before, protocol_errors - protocol_before));
    for (int distance = 1; distance <= 2; distance++) begin
      if (killed_refusals[distance] - refusals_before[distance] != 4)
        fail($sformatf("%0d refusals of cells killed %0d cycles after the first beat, 4 driven",
                       killed_refusals[distance] - refusals_before[distance], distance));
    end
    profile.dest_focus = -1;
    drain("end");
    check_admission_counts("end");
  endtask

  task automatic test_ecc();
    int voq_a, voq_b;
    int unsigned corrected_before;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c].alpha_exp = 4'sd7;
      class_cfg[c].beta_exp  = 4'sd7;
    end
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    voq_a = int'(voq_index(port_t'(1), class_t'(0)));
    voq_b = int'(voq_index(port_t'(2), class_t'(0)));
    send_cells(40, 1, 0);
    send_cells(40, 2, 0);
    settle("stored");

    // Single-bit data errors in every bank are corrected and counted
    for (int b = 0; b < BEATS; b++) begin
      issue_one(voq_a);
      corrupt_bank(b, forced_cycle + longint'(IB_BANK_DELAY) + longint'(b) + 1, lane_bits(
                   below(LANES), below(LANE_CODE_W), -1));
      expect_event(ecc_corrected_seen, b + 1, "corrected data");
    end
    if (ecc_uncorrected_seen != 0) fail("single-bit data error reported uncorrectable");

    // A double-bit error poisons its beat
    for (int b = 0; b < BEATS; b++) begin
      int first;
      first = below(LANE_CODE_W - 1);
      issue_one(voq_a);
      corrupt_cell = int'(forced_id);
      corrupt_double_beat = b;
      corrupt_bank(b, forced_cycle + longint'(IB_BANK_DELAY) + longint'(b) + 1, lane_bits(
                   below(LANES), first, first + 1));
      expect_event(ecc_uncorrected_seen, b + 1, "uncorrectable data");
    end
    corrupt_cell = -1;
    corrupt_double_beat = -1;

    // A single-bit error in a link pointer is corrected on the way
    corrected_before = ptr_corrected_seen;
    for (int k = 0; k < 4; k++) begin
      issue_one(voq_a);
      corrupt_link(forced_cycle + 3, PTR_CODE_W'(1) << below(PTR_CODE_W));
    end
    expect_event(ptr_corrected_seen, corrected_before + 4, "corrected link");
    drain("after link errors");

    // Free-list entries: one corrected, one lost. A fill first uses up the
    // bump counter, so that later cells take their addresses from the free list.
    fill("bump used up", 20);
    drain("after first fill");
    fork
      corrupt_free_list(PTR_CODE_W'(1) << below(PTR_CODE_W), 1'b0);
    join_none
    send_cells(40, 1, 0);
    drain("free list single");
    expect_event(ptr_corrected_seen, corrected_before + 5, "corrected free-list entry");
    fork
      corrupt_free_list(PTR_CODE_W'(3) << below(PTR_CODE_W - 1), 1'b1);
    join_none
    send_cells(20, 1, 0);
    drain("free list double");
    expect_event(ptr_uncorrected_seen, 1, "lost free-list entry");

    // The lost address leaves the pool one cell smaller
    fill("after a lost address", 20);
    if (stored_cells() != SHARED_CELLS - 1)
      fail($sformatf("%0d cells stored with one address lost", stored_cells()));
    drain("after fill");

    // A double-bit link error is counted; quarantine does not exist, so the
    // queue is abandoned by a core reset
    send_cells(8, 2, 0);
    issue_one(voq_b);
    corrupt_link(forced_cycle + 3, PTR_CODE_W'(5));
    expect_event(ptr_uncorrected_seen, 2, "uncorrectable link");
    core_reset(4);
    set_port_up(1'b1);
    settle("after reset");
    send_cells(30, -1, 0);
    drain("end");
  endtask

  // Exact threshold boundaries: no matchings and no frees while a queue or a
  // class fills, so every verdict is decided by the rule alone
  task automatic test_thresholds();
    threshold_round_t rounds[$];
    rounds.push_back('{alpha: -2, beta: 7, dest: 3, stored: 203});
    rounds.push_back('{alpha: 0, beta: 7, dest: 3, stored: 508});
    rounds.push_back('{alpha: -8, beta: 7, dest: 3, stored: 3});
    rounds.push_back('{alpha: 7, beta: -1, dest: -1, stored: 339});
    rounds.push_back('{alpha: 7, beta: -8, dest: -1, stored: 3});
    rounds.push_back('{alpha: 1, beta: 0, dest: 0, stored: 508});
    rounds.push_back('{alpha: -3, beta: -2, dest: 3, stored: 113});
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    foreach (rounds[r]) begin
      int unsigned ambiguous_before;
      int unsigned drops_before;
      class_cfg[2].alpha_exp = EXP_W'(rounds[r].alpha);
      class_cfg[2].beta_exp  = EXP_W'(rounds[r].beta);
      apply_config();
      run_for(4);
      ambiguous_before = ambiguous_verdicts;
      drops_before = congestion_drops;
      profile.class_focus = 2;
      profile.dest_focus = rounds[r].dest;
      fill($sformatf("alpha %0d beta %0d", rounds[r].alpha, rounds[r].beta), 12);
      if (stored_cells() != rounds[r].stored)
        fail($sformatf(
             "alpha %0d beta %0d stored %0d cells, the rule gives %0d",
             rounds[r].alpha,
             rounds[r].beta,
             stored_cells(),
             rounds[r].stored
             ));
      if (ambiguous_verdicts != ambiguous_before || congestion_drops < drops_before + 12)
        fail("threshold round not decided by the rule alone");
      profile.class_focus = -1;
      profile.dest_focus  = -1;
      drain($sformatf("drain alpha %0d beta %0d", rounds[r].alpha, rounds[r].beta));
    end
  endtask

  // Unicast and multicast mixed: heads, claims split over matchings,
  // removals, empty residues, lossless classes, a buffer kept nearly full so
  // that freed addresses are reused at once, and core resets in mid-traffic
  task automatic test_mcast();
    mcast_sched_on = 1'b1;
    class_cfg[0].alpha_exp = 4'sd1;
    class_cfg[0].beta_exp = 4'sd2;
    class_cfg[1].alpha_exp = 4'sd0;
    class_cfg[1].beta_exp = 4'sd1;
    class_cfg[2].alpha_exp = -4'sd1;
    class_cfg[2].beta_exp = 4'sd0;
    class_cfg[5].lossless = 1'b1;
    class_cfg[5].ll_credits = IB_COUNT_W'(40);
    class_cfg[6].lossless = 1'b1;
    class_cfg[6].ll_credits = IB_COUNT_W'(48);
    class_cfg[7].lossless = 1'b1;
    class_cfg[7].ll_credits = IB_COUNT_W'(24);
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");

    profile.send = 1;
    profile.issue = 1;
    profile.idle_percent = 10;
    profile.gap_percent = 5;
    profile.abort_percent = 2;
    profile.mcast_percent = 30;
    profile.drop_credit_percent = 2;
    profile.overrun_percent = 1;
    profile.remove_percent = 3;
    profile.mcast_issue_percent = 50;
    profile.issue_percent = 100;
    run_for(run_cycles / 5);
    settle("mixed");

    // Nearly full buffer: every address is reused soon after its free
    for (int c = 0; c < 5; c++) begin
      class_cfg[c].alpha_exp = 4'sd7;
      class_cfg[c].beta_exp  = 4'sd7;
    end
    apply_config();
    profile.idle_percent  = 0;
    profile.issue_percent = 25;
    run_for(run_cycles / 5);
    if (max_stored < SHARED_CELLS - 40)
      fail($sformatf("buffer only reached %0d cells", max_stored));
    settle("nearly full");

    // Mostly multicast, claimed one output at a time
    profile.issue_percent = 100;
    profile.mcast_percent = 70;
    profile.mcast_issue_percent = 80;
    run_for(run_cycles / 5);
    settle("mostly multicast");

    for (int k = 0; k < 3; k++) begin
      run_for(200 + below(100));
      core_reset(1 + below(4));
      set_port_up(1'b1);
    end
    profile.mcast_percent = 30;
    run_for(run_cycles / 5);
    drain("end");

    if (mc_claims == 0 || mc_empty_frees == 0 || mc_removes == 0 || mc_issues == 0
        || cells_aborted == 0 || sops_after_reset < 1)
      fail("a stimulus class was not exercised");
    if (max_head_gap > 5)
      fail($sformatf("next head shown %0d cycles after an advance", max_head_gap));
  endtask

  function automatic cell_info_t directed_cell(bit mcast, int dest, port_mask_t fanout, int tclass);
    cell_info_t info;
    info = '0;
    info.mcast = mcast;
    info.dest = port_t'(dest);
    info.fanout = fanout;
    info.tclass = class_t'(tclass);
    return info;
  endfunction

  // Send the directed cells queued in directed_info and wait for them
  task automatic send_directed();
    profile_t saved;
    saved = profile;
    profile.send = 1;
    profile.idle_percent = 0;
    profile.gap_percent = 0;
    profile.abort_percent = 0;
    while (directed_info.size() > 0) @(posedge clk);
    profile.send = 0;
    while (drv_active) @(posedge clk);
    repeat (8) @(posedge clk);
    profile = saved;
  endtask

  task automatic claim_head(int c, bit late);
    int unsigned waited;
    force_claim_class = c;
    force_claim_late = late;
    profile.issue = 1;
    waited = 0;
    while (force_claim_class >= 0) begin
      @(posedge clk);
      if (waited++ > 200) fail($sformatf("class %0d head could not be claimed", c));
    end
    force_claim_late = 1'b0;
    profile.issue = 0;
  endtask

  task automatic wait_head(int c);
    int unsigned waited;
    waited = 0;
    while (head_id[c] < 0) begin
      @(posedge clk);
      if (waited++ > 100) fail($sformatf("class %0d head not shown", c));
    end
  endtask

  // Double-bit errors in the next free-list words the allocator reads, written
  // into the RAM model so that the allocator meets them at its own pace
  task automatic lose_free_list_words(int unsigned words);
`ifdef MCQ_ASAP7_MACROS
    fail("free-list words are corrupted in the RAM model, which a macro build does not have");
`else
    int unsigned slot;
    @(negedge clk);
    slot = int'(u_buffer.u_alloc.read_ptr);
    for (int unsigned k = 0; k < words; k++) begin
      u_buffer.u_alloc.u_free_list.g_model.memory[(slot+k)%IB_CELLS] ^= PTR_CODE_W'(3) << below(
          PTR_CODE_W - 1
      );
      record(EV_LOST, 0, '0, '0, 1'b1);
    end
`endif
  endtask

  // Every address handed out once, so that later cells take theirs from the
  // free list
  task automatic use_every_address(string where);
    profile_t saved;
    saved = profile;
    profile.issue = 1;
    profile.issue_percent = 100;
    send_cells(IB_CELLS + 80, -1, -1);
    profile = saved;
    drain(where);
    if (u_buffer.u_alloc.bump_ready) fail($sformatf("%s: bump counter not used up", where));
  endtask

  // With no matchings, the sender spends every lossless credit at line rate
  // and the buffer must keep every cell although IB_SPARE addresses are lost
  task automatic spend_credits(string where, int unsigned lose_after);
    int unsigned sent_before;
    int unsigned refused_before;
    int unsigned lost_events_before;
    int unsigned target;
    sent_before = cells_sent;
    refused_before = cells_refused;
    lost_events_before = ptr_uncorrected_seen;
    target = cells_sent + SHARED_CELLS;
    profile.send = 1;
    profile.issue = 0;
    while (cells_sent < sent_before + lose_after) @(posedge clk);
    lose_free_list_words(IB_SPARE);
    while (cells_sent < target) @(posedge clk);
    profile.send = 0;
    while (drv_active) @(posedge clk);
    repeat (16) @(posedge clk);
    $display("%s: %0d cells sent, %0d refused, %0d stored, %0d addresses lost", where,
             cells_sent - sent_before, cells_refused - refused_before, stored_cells(),
             ptr_uncorrected_seen - lost_events_before);
    if (ptr_uncorrected_seen - lost_events_before != IB_SPARE)
      fail($sformatf(
           "%s: %0d lost free-list entries reported, %0d corrupted",
           where,
           ptr_uncorrected_seen - lost_events_before,
           IB_SPARE
           ));
    if (cells_refused != refused_before)
      fail($sformatf(
           "%s: %0d cells refused with every one sent on a credit",
           where,
           cells_refused - refused_before
           ));
    if (stored_cells() != SHARED_CELLS)
      fail($sformatf("%s: %0d cells stored, %0d expected", where, stored_cells(), SHARED_CELLS));
    settle(where);
    drain(where);
  endtask

  // Eight lossless reserves take the whole buffer less its spares, and a run
  // of IB_SPARE lost free-list entries is met first by an idle input with a
  // full prefetch, then in the middle of cells at line rate
  task automatic test_free_list_run();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c].lossless   = 1'b1;
      class_cfg[c].ll_credits = IB_COUNT_W'(SHARED_CELLS / NUM_CLASSES);
    end
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    if (pool_model() != 0) fail("reserves leave a shared pool");
    for (int round = 0; round < 2; round++) begin
      string where;
      where = (round == 0) ? "run met at rest" : "run met at line rate";
      use_every_address({where, ", first use"});
      spend_credits(where, (round == 0) ? 0 : 40);
      if (round == 0) begin
        core_reset(4);
        set_port_up(1'b1);
        settle("after reset");
      end
    end
  endtask

  // Directed order cases
  task automatic test_order();
    int v;
    longint first_inc;
    longint last_inc;
    int unsigned target;
    port_mask_t all_but_low;
    mcast_sched_on = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c].alpha_exp = 4'sd7;
      class_cfg[c].beta_exp  = 4'sd7;
    end
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    profile.issue_percent = 100;
    profile.mcast_issue_percent = 100;

    // Heads show no residue, so that every release here is ordinary. The
    // conditional test takes the same cases with residues.
    residue_shown = 1'b0;

    // A unicast cell behind a multicast cell naming its output waits for the claim
    v = int'(voq_index(port_t'(1), class_t'(0)));
    directed_info.push_back(directed_cell(1'b1, 0, port_mask_t'(2), 0));
    directed_info.push_back(directed_cell(1'b0, 1, '0, 0));
    directed_info.push_back(directed_cell(1'b0, 2, '0, 0));
    send_directed();
    wait_head(0);
    run_for(100);
    if (sched[v] != 0) fail("unicast cell released before the multicast cell ahead was claimed");
    if (sched[int'(voq_index(port_t'(2), class_t'(0)))] != 1)
      fail("unicast cell to an output the multicast cell does not name was held");
    claim_head(0, 1'b0);
    run_for(12);
    if (sched[v] != 1) fail("unicast cell not released within 12 cycles of the claim");
    drain("after the first claim");

    // The claim lands around the enqueue that installs the frontier: sweep
    // its cycle over both parities
    for (int offset = 0; offset < 16; offset++) begin
      directed_info.push_back(directed_cell(1'b1, 0, port_mask_t'(2), 1));
      send_directed();
      wait_head(1);
      directed_info.push_back(directed_cell(1'b0, 1, '0, 1));
      fork
        send_directed();
        begin
          while (drove_sop == 1'b0) @(posedge clk);
          repeat (offset / 2 + 2) @(posedge clk);
          claim_head(1, offset[0]);
        end
      join
      settle($sformatf("claim at offset %0d", offset));
      drain($sformatf("drain at offset %0d", offset));
    end

    // A cell joins a VOQ in the cycle the walker releases its frontier, which
    // is the VOQ's tail: the walker takes the link written in that cycle
    for (int offset = 0; offset < 12; offset++) begin
      directed_info.push_back(directed_cell(1'b1, 0, port_mask_t'(2), 1));
      directed_info.push_back(directed_cell(1'b0, 1, '0, 1));
      send_directed();
      wait_head(1);
      directed_info.push_back(directed_cell(1'b0, 1, '0, 1));
      fork
        send_directed();
        begin
          while (drove_sop == 1'b0) @(posedge clk);
          repeat (offset / 2 + 1) @(posedge clk);
          claim_head(1, offset[0]);
        end
      join
      settle($sformatf("enqueue behind a released tail, offset %0d", offset));
      drain($sformatf("drain behind a released tail, offset %0d", offset));
    end
    if (walk_bypasses == 0) fail("no walker read took a link written in the same cycle");

    // Walker race: many VOQs become ready at once behind a claim while the
    // next multicast cell names the same outputs
    if (NUM_PORTS >= 4) begin
      all_but_low = '1;
      all_but_low[1:0] = 2'b00;
      directed_info.push_back(directed_cell(1'b1, 0, port_mask_t'(2), 2));
      directed_info.push_back(directed_cell(1'b1, 0, all_but_low, 2));
      for (int j = 2; j < NUM_PORTS; j++) begin
        directed_info.push_back(directed_cell(1'b0, j, '0, 2));
        directed_info.push_back(directed_cell(1'b0, j, '0, 2));
      end
      directed_info.push_back(directed_cell(1'b1, 0, all_but_low, 2));
      for (int j = 2; j < NUM_PORTS; j++) directed_info.push_back(directed_cell(1'b0, j, '0, 2));
      send_directed();
      profile.issue = 1;
      drain("walker race");
      profile.issue = 0;
    end

    // Release rate: every output's VOQ holds cells behind one multicast cell,
    // which is then claimed whole. The second round issues a backlog of
    // another class at full rate meanwhile, so dequeues take their link reads.
    for (int round = 0; round < 2; round++) begin
      int unsigned incs_at_claim;
      real rate;
      if (round == 1) begin
        for (int k = 0; k < 12 * NUM_PORTS; k++)
        directed_info.push_back(directed_cell(1'b0, k % NUM_PORTS, '0, 4));
      end
      directed_info.push_back(directed_cell(1'b1, 0, '1, 3));
      for (int k = 0; k < 8; k++) begin
        for (int j = 0; j < NUM_PORTS; j++) directed_info.push_back(directed_cell(1'b0, j, '0, 3));
      end
      send_directed();
      wait_head(3);
      target = 8 * NUM_PORTS;
      incs_at_claim = 0;
      for (int j = 0; j < NUM_PORTS; j++)
      incs_at_claim += incs_seen[int'(voq_index(port_t'(j), class_t'(3)))];
      if (sched_of_class(3) != 0)
        fail("cells released before the multicast cell ahead was claimed");
      claim_head(3, 1'b0);
      if (round == 1) profile.issue = 1;
      first_inc = -1;
      last_inc  = -1;
      for (int waited = 0; waited < 20 * target; waited++) begin
        int total;
        @(posedge clk);
        total = 0;
        for (int j = 0; j < NUM_PORTS; j++)
        total += incs_seen[int'(voq_index(port_t'(j), class_t'(3)))];
        total -= incs_at_claim;
        if (total > 0 && first_inc < 0) first_inc = cycle;
        if (total == int'(target)) begin
          last_inc = cycle;
          break;
        end
      end
      if (last_inc < 0) fail("released cells did not all reach the schedulable counts");
      rate = 4.0 * real'(target - 1) / real'(last_inc - first_inc);
      $display("release rate %s: %0d cells in %0d cycles, %.2f per slot",
               round == 1 ? string'("with dequeues") : string'("alone"), target,
               last_inc - first_inc, rate);
      if (rate < 2.0) fail("walker released fewer than two cells per slot");
      profile.issue = 1;
      drain($sformatf("release rate %0d", round));
      profile.issue = 0;
    end
    residue_shown = 1'b1;
    drain("end");
  endtask

  // Conditional release: a unicast cell one claim short of its barrier joins
  // its VOQ's group while the head it waits for names its output
  task automatic test_cond();
    int         j;
    int         v;
    int         gone_output;
    int         gone_voq;
    port_mask_t one;
    port_mask_t gone;
    int unsigned promotes_before;
    int unsigned clears_before;
    mcast_sched_on = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c].alpha_exp = 4'sd7;
      class_cfg[c].beta_exp  = 4'sd7;
    end
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    profile.issue_percent = 100;
    profile.mcast_issue_percent = 100;
    j = 1;
    one = port_mask_t'(1) << j;
    v = int'(voq_index(port_t'(j), class_t'(0)));

    // U0, M1 {j}, U2: U0 is ordinary, U2 conditional, and only U0 hides M1
    directed_info.push_back(directed_cell(1'b0, j, '0, 0));
    directed_info.push_back(directed_cell(1'b1, 0, one, 0));
    directed_info.push_back(directed_cell(1'b0, j, '0, 0));
    send_directed();
    wait_head(0);
    run_for(30);
    if (sched[v] != 1 || cond[v] != 1)
      fail($sformatf("U0, M1, U2: counts %0d and %0d, expected one of each", sched[v], cond[v]));
    if (mcast_head.order_block[0][j] !== 1'b0 || mcast_head.order_single[0][j] !== 1'b1)
      fail("U0, M1, U2: the conditional cell hides the head");
    promotes_before = cond_promotes;
    drain("U0, M1, U2");
    if (cond_promotes == promotes_before) fail("U0, M1, U2: group never promoted");

    // A flow alternating unicast and multicast cells to one output
    for (int k = 0; k < 12; k++) begin
      directed_info.push_back(directed_cell(1'b0, j, '0, 1));
      directed_info.push_back(directed_cell(1'b1, 0, one, 1));
    end
    directed_info.push_back(directed_cell(1'b0, j, '0, 1));
    fork
      send_directed();
      begin
        run_for(40);
        profile.issue = 1;
      end
    join
    drain("alternating flow");
    profile.issue = 0;

    // U1 and U3 behind M1 with one barrier: the walker's step for U3 is swept
    // around the cycle in which the claim of M1 for j lands. M1 also names
    // another output, so that the claim does not move the head on, which
    // would hold the walker off the link RAM in that cycle.
    for (int offset = 0; offset < 48; offset++) begin
      residue_lag = offset >= 24;
      force_claim_mask = one;
      directed_info.push_back(directed_cell(1'b1, 0, one | (port_mask_t'(1) << (j + 1)), 2));
      directed_info.push_back(directed_cell(1'b0, j, '0, 2));
      send_directed();
      wait_head(2);
      directed_info.push_back(directed_cell(1'b0, j, '0, 2));
      fork
        send_directed();
        begin
          while (drove_sop == 1'b0) @(posedge clk);
          repeat ((offset % 24) / 2 + 1) @(posedge clk);
          claim_head(2, offset[0]);
        end
      join
      force_claim_mask = '1;
      settle($sformatf("claim around a conditional step, offset %0d", offset));
      drain($sformatf("drain around a conditional step, offset %0d", offset));
    end
    residue_lag = 1'b0;
    $display("claims during a conditional step %0d, steps in the cycle of a claim %0d",
             claims_in_step, claim_cycle_steps);
    if (claims_in_step == 0) fail("no claim landed during a conditional step");
    if (claim_cycle_steps == 0) fail("no conditional step met a claim in its own cycle");

    // A drain with a conditional group waiting. The output leaves the head's
    // residue only after the drain, and the group must stay gone.
    gone_output = (int'(PORT) + 1) % NUM_PORTS;
    gone = port_mask_t'(1) << gone_output;
    gone_voq = int'(voq_index(port_t'(gone_output), class_t'(3)));
    for (int round = 0; round < 2; round++) begin
      directed_info.push_back(directed_cell(1'b1, 0, gone, 3));
      for (int k = 0; k < 2 + round; k++) begin
        directed_info.push_back(directed_cell(1'b0, gone_output, '0, 3));
      end
      send_directed();
      wait_head(3);
      run_for(30);
      if (!u_buffer.u_order.group_valid[gone_voq] || cond[gone_voq] != 2 + round)
        fail($sformatf("drain: group of %0d cells expected before the flush", 2 + round));
      clears_before = cond_clears;
      masked_outputs = gone;
      flush_ports(gone, 2000);
      run_for(8);
      if (u_buffer.u_order.group_valid[gone_voq] || cond_clears != clears_before + 1)
        fail("drain: conditional group not cleared");
      profile.remove_percent = 100;
      profile.issue = 1;
      while (residue[3] != '0) @(posedge clk);
      profile.issue = 0;
      profile.remove_percent = 0;
      repeat (20) begin
        @(posedge clk);
        if (u_buffer.u_order.group_valid[gone_voq] || u_buffer.u_order.ready[gone_voq])
          fail("drain: drained VOQ woken by the removal");
      end
      end_flush();
      masked_outputs = '0;

      // Traffic to the output again, behind a new multicast cell
      directed_info.push_back(directed_cell(1'b0, gone_output, '0, 3));
      directed_info.push_back(directed_cell(1'b1, 0, gone, 3));
      directed_info.push_back(directed_cell(1'b0, gone_output, '0, 3));
      send_directed();
      drain($sformatf("after a drain with a group, round %0d", round));
    end
    if (cond_issues == 0) $display("no cell was issued from a conditional count");
    drain("end");
  endtask

  // Quarantine of a VOQ while its conditional group waits: a double-bit
  // error in the link the walker reads on the group's first step
  task automatic test_cond_quarantine();
    int         j;
    int         v;
    port_mask_t one;
    int unsigned waited;
    mcast_sched_on = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c].alpha_exp = 4'sd7;
      class_cfg[c].beta_exp  = 4'sd7;
    end
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    j = 2;
    one = port_mask_t'(1) << j;
    v = int'(voq_index(port_t'(j), class_t'(1)));

    // The head is kept from the walker until the cells are stored
    residue_shown = 1'b0;
    directed_info.push_back(directed_cell(1'b1, 0, one, 1));
    for (int k = 0; k < 3; k++) directed_info.push_back(directed_cell(1'b0, j, '0, 1));
    send_directed();
    wait_head(1);
    run_for(20);
    if (cond[v] != 0 || sched[v] != 0) fail("quarantine: cells counted before the residue shows");
    fork
      begin
        waited = 0;
        @(negedge clk);
        while (!(u_buffer.walk_read_grant && u_buffer.u_order.q_voq == voq_t'(v))) begin
          if (waited++ > 200) fail("quarantine: no walker read of the VOQ");
          @(negedge clk);
        end
        corrupt_link(cycle + 1, PTR_CODE_W'(6));
      end
      residue_shown = 1'b1;
    join
    expect_event(ptr_uncorrected_seen, 1, "uncorrectable link");
    if (!u_buffer.quarantined[v]) fail("quarantine: VOQ not quarantined");
    if (u_buffer.u_order.group_valid[v] || cond[v] != 0 || cond_clears != 1)
      fail("quarantine: conditional group not cleared");

    // The bench does not model the reclaim walk, so the input starts again
    core_reset(4);
    set_port_up(1'b1);
    settle("after reset");
    profile.issue_percent = 100;
    profile.mcast_issue_percent = 100;
    directed_info.push_back(directed_cell(1'b0, j, '0, 1));
    directed_info.push_back(directed_cell(1'b1, 0, one, 1));
    directed_info.push_back(directed_cell(1'b0, j, '0, 1));
    send_directed();
    drain("end");
  endtask

  // Drain of one or two outputs' VOQs under traffic and matchings for the
  // other outputs, with cells still arriving for the drained outputs
  task automatic test_flush_drain();
    port_mask_t gone;
    int         first;
    int         second;
    class_cfg[2].lossless = 1'b1;
    class_cfg[2].ll_credits = IB_COUNT_W'(120);
    class_cfg[5].lossless = 1'b1;
    class_cfg[5].ll_credits = IB_COUNT_W'(60);
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");

    for (int round = 0; round < 3; round++) begin
      first = (int'(PORT) + 1 + round) % NUM_PORTS;
      second = (first + 2) % NUM_PORTS;
      if (second == int'(PORT)) second = (second + 1) % NUM_PORTS;
      gone = '0;
      gone[first] = 1'b1;
      if (round != 1) gone[second] = 1'b1;

      // Cells for the outputs gather while no matching takes them
      masked_outputs = gone;
      profile.send = 1;
      profile.issue = 1;
      profile.issue_percent = 60;
      profile.idle_percent = 5;
      profile.gap_percent = 5;
      profile.abort_percent = 2;
      run_for(run_cycles / 4);
      if (u_buffer.u_flush.drain_want != '0) fail("drain wanted before the flush");
      run_for(30);

      // Flush under traffic, with cells still arriving for the outputs for a while
      fork
        begin
          run_for(100);
          avoid_outputs = gone;
        end
      join_none
      flush_ports(gone, 20000);
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (gone[v/NUM_CLASSES] && (u_buffer.voq_len[v] != '0 || u_buffer.u_order.blocked[v]
                                    || u_buffer.u_order.released[v] != '0))
          fail($sformatf("VOQ %0d not empty after its drain", v));
      end
      end_flush();
      avoid_outputs = '0;
      masked_outputs = '0;
      settle($sformatf("after flush %0d", round));
    end
    drain("end");
    if (cells_drained < 50 || drain_beside_issue == 0)
      fail($sformatf("drain not exercised (%0d cells, %0d beside issues)", cells_drained,
                     drain_beside_issue));
    $display("drained %0d cells, %0d drains beside a dequeue", cells_drained, drain_beside_issue);
  endtask

  // Re-initialization of the whole input with unicast and multicast cells
  // queued and a lost free-list address, then traffic again
  task automatic test_flush_reinit();
    port_mask_t gone;
    mcast_sched_on = 1'b1;
    class_cfg[1].lossless = 1'b1;
    class_cfg[1].ll_credits = IB_COUNT_W'(200);
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");
    gone = '0;
    gone[PORT] = 1'b1;

    for (int round = 0; round < 3; round++) begin
      profile.send = 1;
      profile.issue = 1;
      profile.issue_percent = 30;
      profile.mcast_percent = 20;
      profile.idle_percent = 5;
      profile.gap_percent = 5;
      run_for(run_cycles / 4);
      if (round == 1) corrupt_free_list(PTR_CODE_W'(3), 1'b1);

      // Port down, matchings in flight finish, then the flush
      profile.send = 0;
      while (drv_active) @(posedge clk);
      set_port_up(1'b0);
      profile.issue = 0;
      while (planned.size() > 0 || late_claim || expect_plane[0].size() > 0
             || expect_plane[1].size() > 0)
        @(posedge clk);
      run_for(40);
      flush_ports(gone, 4000);
      if (reinits_seen != round + 1) fail("no re-initialization");
      // The count takes a cycle per class, and done follows within four cycles
      if (cycle - reinit_cycle > longint'(NUM_CLASSES + 4))
        fail($sformatf("done %0d cycles after the re-initialization of %0d cells",
                       cycle - reinit_cycle, reinit_cells));
      if (reinit_cells <= NUM_CLASSES + 4)
        fail($sformatf("only %0d cells queued at the re-initialization", reinit_cells));
      if (u_buffer.u_alloc.bump != '0 || u_buffer.u_alloc.stored != '0
          || u_admission.lost_addresses != '0 || u_admission.lossy_stored != '0)
        fail("allocator or admission not cleared");
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (u_buffer.voq_len[v] != '0 || u_buffer.u_order.released[v] != '0
            || u_buffer.u_order.blocked[v]
            || u_buffer.u_order.claimed[v] != u_buffer.u_order.enqueued[v])
          fail($sformatf("VOQ %0d state left after the re-initialization", v));
      end
      if (mcast_head.head_valid != '0) fail("multicast head shown after the re-initialization");
      end_flush();
      set_port_up(1'b1);
      settle($sformatf("after re-initialization %0d", round));
    end
    profile.send = 1;
    profile.issue = 1;
    profile.issue_percent = 100;
    run_for(run_cycles / 4);
    drain("end");
  endtask

  // Order state of a drained VOQ: a frontier blocked behind a multicast cell
  // naming the flushed output is dropped by the drain, and the removal of
  // that output from the head afterwards wakes nothing
  task automatic test_flush_order();
    int         gone_output;
    int         v;
    port_mask_t gone;
    mcast_sched_on = 1'b1;
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");

    // Ordinary releases only. The conditional test drains a waiting group.
    residue_shown = 1'b0;
    gone_output = (int'(PORT) + 1) % NUM_PORTS;
    gone = '0;
    gone[gone_output] = 1'b1;
    v = int'(voq_index(port_t'(gone_output), class_t'(3)));

    for (int round = 0; round < 4; round++) begin
      directed_info.push_back(directed_cell(1'b1, 0, gone, 3));
      for (int k = 0; k < 3 + round; k++) begin
        directed_info.push_back(directed_cell(1'b0, gone_output, '0, 3));
      end
      directed_info.push_back(directed_cell(1'b0, (gone_output + 1) % NUM_PORTS, '0, 3));
      send_directed();
      wait_head(3);
      run_for(20);
      if (!u_buffer.u_order.blocked[v] || u_buffer.u_order.released[v] != '0)
        fail("unicast cells not blocked behind the multicast head");

      // The round picks whether the frontier is ready when the flush starts
      masked_outputs = gone;
      if (round[0]) begin
        profile.remove_percent = 100;
        profile.issue = 1;
        while (residue[3] != '0) @(posedge clk);
        profile.issue = 0;
        profile.remove_percent = 0;
        run_for(20);
        if (u_buffer.u_order.blocked[v] || u_buffer.u_order.released[v] != u_buffer.voq_len[v])
          fail("cells not released after the removal");
      end
      flush_ports(gone, 2000);
      if (u_buffer.voq_len[v] != '0 || u_buffer.u_order.blocked[v] || u_buffer.u_order.ready[v]
          || u_buffer.u_order.released[v] != '0)
        fail("order state of the drained VOQ left");

      // Removal of the output from the head after the drain
      if (!round[0]) begin
        profile.remove_percent = 100;
        profile.issue = 1;
        while (residue[3] != '0) @(posedge clk);
        profile.issue = 0;
        profile.remove_percent = 0;
      end
      repeat (20) begin
        @(posedge clk);
        if (u_buffer.u_order.ready[v] || u_buffer.u_order.moving[v])
          fail("drained VOQ woken by the removal");
      end
      end_flush();
      masked_outputs = '0;
      profile.issue = 1;
      drain($sformatf("after order flush %0d", round));
      profile.issue = 0;
    end
  endtask

  // Multicast cells that lose outputs between their first and last beat, as
  // the ingress port shows them, first at random and then across a port
  // disable: a slow cell for outputs j and k (then j alone) starts, j goes
  // down, its column is drained and flushed, and the last beat comes after
  // the drain. The cell must keep k only, or be freed with no output left,
  // and every lost copy is counted once.
  task automatic test_mcast_narrow();
    int         gone_output;
    int         other_output;
    port_mask_t gone;
    longint     last_beat_cycle;
    mcast_sched_on = 1'b1;
    class_cfg[5].lossless = 1'b1;
    class_cfg[5].ll_credits = IB_COUNT_W'(40);
    apply_config();
    run_for(4);
    set_port_up(1'b1);
    settle("advertisement");

    profile.send = 1;
    profile.issue = 1;
    profile.idle_percent = 10;
    profile.gap_percent = 10;
    profile.abort_percent = 2;
    profile.mcast_percent = 50;
    profile.narrow_percent = 30;
    profile.remove_percent = 3;
    profile.mcast_issue_percent = 50;
    profile.issue_percent = 100;
    run_for(run_cycles / 2);
    drain("random narrowing");
    if (cells_narrowed == 0 || cells_emptied == 0 || mc_empty_frees == 0)
      fail("no multicast cell lost outputs during arrival");
    $display("multicast cells that lost outputs during arrival %0d (every output %0d)",
             cells_narrowed, cells_emptied);

    gone_output = (int'(PORT) + 1) % NUM_PORTS;
    other_output = (int'(PORT) + 2) % NUM_PORTS;
    gone = '0;
    gone[gone_output] = 1'b1;
    profile = quiet_profile();
    for (int round = 0; round < 2; round++) begin
      int unsigned slow_id;
      int unsigned narrowed_before;
      narrowed_before = cells_narrowed;

      // The slow cell, alone on the interface
      profile.send = 0;
      profile.issue = 0;
      while (drv_active) @(posedge clk);
      directed_info.push_back(directed_cell(1'b1, 0,
                                            gone | (round == 0 ? port_mask_t'(1) << other_output
                                                               : '0), 0));
      directed_slow_gap = 30;
      profile.send = 1;
      while (directed_info.size() > 0) @(posedge clk);
      profile.send = 0;
      slow_id = drv_id;
      run_for(4);

      // The output goes down, and the drain of its column follows
      outputs_down = gone;
      set_port_up(1'b1);
      masked_outputs = gone;
      avoid_outputs = gone;
      run_for(30);
      flush_ports(gone, 2000);
      end_flush();
      if (!drv_active || cells[slow_id].eop_cycle >= 0)
        fail("slow cell complete before the flush ended");
      while (drv_active) @(posedge clk);
      last_beat_cycle = cycle;
      run_for(20);

      // Up again, then the cell is taken for what is left of its fanout
      outputs_down = '0;
      set_port_up(1'b1);
      masked_outputs = '0;
      avoid_outputs = '0;
      if (cells_narrowed != narrowed_before + 1)
        fail($sformatf("slow cell %0d kept output %0d", slow_id, gone_output));
      drain($sformatf("slow cell %0d", round));
      $display("slow cell %0d: last beat in cycle %0d", round, last_beat_cycle);
    end
  endtask

  function automatic int sched_of_class(int c);
    int total;
    total = 0;
    for (int j = 0; j < NUM_PORTS; j++) total += sched[int'(voq_index(port_t'(j), class_t'(c)))];
    return total;
  endfunction

  task automatic run_test();
    case (test)
      "random": test_random();
      "same_voq": test_same_voq();
      "fill": test_fill();
      "credits": test_credits();
      "ecc": test_ecc();
      "thresholds": test_thresholds();
      "early_abort": test_early_abort();
      "mcast": test_mcast();
      "order": test_order();
      "flush_drain": test_flush_drain();
      "flush_reinit": test_flush_reinit();
      "flush_order": test_flush_order();
      "mcast_narrow": test_mcast_narrow();
      "cond": test_cond();
      "cond_quarantine": test_cond_quarantine();
      "free_list_run": test_free_list_run();
      default: fail($sformatf("unknown test %s", test));
    endcase
    repeat (8) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (drops_seen[c] != drops_expected[c])
        fail($sformatf("class %0d flush drops %0d at the end, expected %0d", c, drops_seen[c],
                       drops_expected[c]));
    end
    if (test != "ecc" && test != "flush_reinit" && test != "free_list_run" && test != "cond_quarantine"
        && (ecc_corrected_seen != 0 || ecc_uncorrected_seen != 0
            || ptr_corrected_seen != 0 || ptr_uncorrected_seen != 0))
      fail("error event without an injected error");
  endtask

  // Clock and edge loop
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) edge_step();

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    rng = seed_from_name(seed_name);
    cycle = 0;
    epoch = 0;
    reset_left = 0;
    reset_end_cycle = -1;
    sops_after_reset = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    forced_voq = -1;
    mcast_sched_on = 1'b0;
    force_claim_late = 1'b0;
    foreach (head_id[c]) head_id[c] = -1;
    foreach (advance_at[c]) advance_at[c] = -1;
    foreach (gap_from[c]) gap_from[c] = -1;
    late_claim = 1'b0;
    force_claim_class = -1;
    port_up = 1'b0;
    corrupt_cell = -1;
    corrupt_double_beat = -1;
    flush_mask = '0;
    flush_start = 0;
    masked_outputs = '0;
    avoid_outputs = '0;
    outputs_down = '0;
    directed_slow_gap = 0;
    drv_slow_gap = 0;
    foreach (drops_expected[c]) drops_expected[c] = 0;
    foreach (drops_seen[c]) drops_seen[c] = 0;
    flush.request <= '0;
    last_issue_voq = -1;
    directed_phase = -1;
    directed_abort_sop = 1'b0;
    directed_drop = 1'b0;
    profile = quiet_profile();
    default_classes();
    cfg.glb  <= '0;
    cfg.port <= '0;
    apply_config();
    cfg.port_up <= '0;
    rx_cell.drop_credit_valid <= 1'b0;
    rx_cell.drop_credit_vc <= '0;
    rx_cell.info <= '0;
    rx_cell.beat_data <= '0;
    issue.plane <= 1'b0;
    mcast_head.advance_valid <= 1'b0;
    mcast_head.advance_class <= '0;
    mcast_head.claim_valid <= 1'b0;
    mcast_head.claim_class <= '0;
    mcast_head.claim_outputs <= '0;
    mcast_head.claim_first <= 1'b0;
    mcast_head.remove_valid <= 1'b0;
    mcast_head.remove_class <= '0;
    mcast_head.remove_outputs <= '0;
    mcast_head.issue_addr <= '0;
    mcast_head.head_residue <= '0;
    residue_shown = 1'b1;
    residue_lag = 1'b0;
    residue_last = '0;
    force_claim_mask = '1;
    $display("%s seed %s port %0d", test_name(), seed_name, PORT);
    core_reset(5);
    run_test();
    report_tallies();
    passed = 1'b1;
    $finish;
  end

  // Watchdog
  initial begin
    wait (run_cycles != 0);
    repeat (run_cycles * 3 + 100000) @(posedge clk);
    fail("watchdog");
  end

  final begin
    if (passed) begin
      $display("PASS %s", test_name());
    end else begin
      $display("FAIL %s: ended before the checks completed", test_name());
      exit(1);
    end
  end

endmodule
