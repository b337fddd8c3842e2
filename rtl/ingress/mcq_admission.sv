// Admission and lossless credits of one input. A verdict takes three cycles
// from the first beat: we register the cell, then look up its queue length,
// its class occupancy and the free part of the shared pool, then compare
// against the thresholds (the pool shifted by the class exponents). Every
// cell gets a verdict, and a drop event when refused, even if a framing error
// ends it first, but only the verdict of a cell still in progress reaches the
// buffer and the counts. Every cell that owes a lossless credit returns it
// once, when it is dropped or when its buffer is freed, through a pending
// count per class that drains one credit per cycle while port_up is high. The
// free record from the buffer is registered on entry, so a freed cell leaves
// the counts, and its credit joins the pending count, one cycle after the
// buffer frees it.
module mcq_admission
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input  logic                       clk,
    input  port_t                      port_id,
    input  logic                       rst_n,
           mcq_cfg_if.unit             cfg,
           mcq_cell_if.sink            rx_cell,
           mcq_admit_if.admission      admit,
    output logic                       rx_credit_valid,
    output class_t                     rx_credit_vc,
           mcq_event_if.admission_unit events
);

  localparam int unsigned SHARED_CELLS = IB_CELLS - IB_SPARE;
  localparam int unsigned SHIFT_MAX = (1 << (EXP_W - 1)) - 1;
  localparam int unsigned THRESH_W = IB_COUNT_W + SHIFT_MAX;
  localparam int unsigned RESERVE_W = IB_COUNT_W + CLASS_W;
  localparam int unsigned POOL_W = IB_COUNT_W + 2;
  localparam int unsigned PENDING_W = IB_COUNT_W + 1;
  localparam int unsigned HALF = NUM_CLASSES / 2;

  typedef logic [IB_COUNT_W-1:0] count_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [1:0] credit_in_t;

  function automatic logic [THRESH_W-1:0] scale(count_t value, logic signed [EXP_W-1:0] exponent);
    logic [EXP_W-1:0] magnitude;
    magnitude = exponent[EXP_W-1] ? (~exponent + 1'b1) : exponent;
    if (exponent[EXP_W-1]) begin
      return THRESH_W'(value) >> magnitude;
    end
    return THRESH_W'(value) << magnitude;
  endfunction

  logic                               port_up;
  logic                               port_up_next;
  logic                               port_up_prev;
  logic                               port_rise;
  logic                               epoch;

  // Configuration pipeline
  class_mask_t                        reserve_class;
  logic        [  RESERVE_W-1:0]      reserve_sum       [2];
  logic        [  RESERVE_W-1:0]      reserve_half      [2];
  logic        [  RESERVE_W-1:0]      reserve_total;
  count_t                             pool;

  // Stored cells
  count_t      [NUM_CLASSES-1:0]      occupancy;
  count_t                             lossy_stored;
  count_t                             lost_addresses;
  logic signed [     POOL_W-1:0]      free_signed;

  // Cell in progress
  logic                               sop;
  logic                               eop;
  logic                               abort_live;
  logic                               cell_live;
  logic                               cell_decided;
  logic                               cell_admitted;
  logic                               cell_lossless;
  logic                               cell_credit;
  class_t                             cell_class;
  class_t                             cell_vc;
  logic                               decided_now;
  logic                               admitted_now;
  logic                               release_cell;
  logic                               abort_credit;

  // Verdict pipeline
  logic                               s1_valid;
  queue_t                             s1_queue;
  class_t                             s1_class;
  class_t                             s1_vc;
  logic                               s1_lossless;
  logic                               s1_credit;

  logic                               s2_valid;
  logic                               s2_killed;
  queue_t                             s2_queue;
  class_t                             s2_class;
  class_t                             s2_vc;
  logic                               s2_lossless;
  logic                               s2_credit;
  logic                               s2_no_buffer;
  count_t                             s2_len;
  count_t                             s2_occupancy;
  count_t                             s2_ll_credits;
  count_t                             s2_free;
  logic                               s2_free_positive;
  logic signed [      EXP_W-1:0]      s2_alpha;
  logic signed [      EXP_W-1:0]      s2_beta;
  logic                               s2_lossy_ok;
  logic                               s2_lossless_ok;
  logic                               s2_admit;

  logic                               verdict_valid;
  logic                               verdict_live;
  logic                               verdict_admit;
  queue_t                             verdict_queue;
  class_t                             verdict_class;
  logic                               verdict_lossless;
  logic                               verdict_credit;
  class_t                             verdict_vc;
  logic                               verdict_epoch;
  logic                               refusal_credit;

  // Admitted cell not yet linked into its queue
  logic                               uncommitted_valid;
  queue_t                             uncommitted_queue;
  logic                               uncommitted_match;

  // Free record, registered on entry
  logic                               freed_valid;
  class_t                             freed_class;
  logic                               freed_lossless;
  logic                               freed_credit;
  class_t                             freed_vc;
  logic                               freed_epoch;

  // Occupancy changes
  logic                               admitted_cell;
  logic        [NUM_CLASSES-1:0]      occupancy_inc;
  logic        [NUM_CLASSES-1:0][1:0] occupancy_dec;
  logic                               lossy_inc;
  logic        [            1:0]      lossy_dec;

  // Credits
  logic                               drop_credit;
  logic                               free_credit;
  credit_in_t  [NUM_CLASSES-1:0]      credit_in;
  pending_t    [NUM_CLASSES-1:0]      pending;
  pending_t    [NUM_CLASSES-1:0]      advertise;
  logic        [NUM_CLASSES-1:0]      credit_sent;
  logic                               credit_any;
  class_t                             credit_pick;

  // Port state
  assign port_up = cfg.port_up[port_id];
  assign port_up_next = cfg.port_up_next[port_id];
  assign port_rise = port_up && !port_up_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_up_prev <= 1'b0;
      epoch        <= 1'b0;
    end else begin
      port_up_prev <= port_up;
      if (port_rise) begin
        epoch <= !epoch;
      end
    end
  end

  // Shared pool
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reserve_class[c] = cfg.cls[c].lossless && cfg.glb.class_enable[c];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      reserve_sum[h] = '0;
      for (int c = h * HALF; c < (h + 1) * HALF; c++) begin
        reserve_sum[h] = reserve_sum[h] + (reserve_class[c] ? RESERVE_W'(cfg.cls[c].ll_credits) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_half <= '{default: '0};
      pool         <= '0;
    end else begin
      reserve_half <= reserve_sum;
      pool <= (reserve_total > RESERVE_W'(SHARED_CELLS)) ? '0
          : count_t'(RESERVE_W'(SHARED_CELLS) - reserve_total);
    end
  end

  assign reserve_total = reserve_half[0] + reserve_half[1];

  // Cell in progress
  assign sop = rx_cell.beat_valid && rx_cell.beat_sop;
  assign eop = rx_cell.beat_valid && rx_cell.beat_eop && !rx_cell.beat_sop && cell_live && !rx_cell.abort;
  assign abort_live = rx_cell.abort && cell_live;
  assign decided_now = cell_decided || verdict_live;
  assign admitted_now = cell_decided ? cell_admitted : verdict_admit;

  // An aborted cell returns its credit here unless its refusal already did
  assign release_cell = abort_live && decided_now && admitted_now;
  assign abort_credit = abort_live && cell_credit && (!decided_now || admitted_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_live <= 1'b0;
    end else begin
      if (eop || abort_live) begin
        cell_live <= 1'b0;
      end
      if (sop) begin
        cell_live <= 1'b1;
      end
    end
  end

  // The verdict of the cell in progress needs no reset, because it is read
  // only while cell_live is set and every first beat clears it
  always_ff @(posedge clk) begin
    cell_decided <= !sop && (cell_decided || verdict_live);
    if (verdict_live) begin
      cell_admitted <= verdict_admit;
    end
  end

  always_ff @(posedge clk) begin
    if (sop) begin
      cell_lossless <= rx_cell.info.lossless;
      cell_credit   <= cfg.cls[rx_cell.info.vc].lossless;
      cell_class    <= rx_cell.info.tclass;
      cell_vc       <= rx_cell.info.vc;
    end
  end

  // Verdict stage 1: register the cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= sop;
    end
  end

  always_ff @(posedge clk) begin
    if (sop) begin
      s1_queue    <= queue_of(rx_cell.info.mcast, rx_cell.info.dest, rx_cell.info.tclass);
      s1_class    <= rx_cell.info.tclass;
      s1_vc       <= rx_cell.info.vc;
      s1_lossless <= rx_cell.info.lossless;
      s1_credit   <= cfg.cls[rx_cell.info.vc].lossless;
    end
  end

  assign admit.lookup_queue = s1_queue;

  // The cell admitted before this one may still be on its way into the queue,
  // so we count it here until the buffer reports its commit. Only one can be
  // on its way, because the next verdict comes at least four cycles later and
  // by then the cell before has been committed.
  assign uncommitted_match  = uncommitted_valid && (uncommitted_queue == s1_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uncommitted_valid <= 1'b0;
    end else if (admitted_cell && !release_cell) begin
      uncommitted_valid <= 1'b1;
    end else if (admit.commit_valid || release_cell) begin
      uncommitted_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (admitted_cell) begin
      uncommitted_queue <= verdict_queue;
    end
  end

  // Verdict stage 2: look up lengths and the free pool
  assign free_signed = $signed(
      POOL_W'(pool)
  ) - $signed(
      POOL_W'(lossy_stored)
  ) - $signed(
      POOL_W'(lost_addresses)
  );

  // An abort in the cycle after a first beat always ends that cell, because
  // the cell before it has ended by then
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_killed <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s2_killed <= s1_valid && abort_live;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_queue         <= s1_queue;
      s2_class         <= s1_class;
      s2_vc            <= s1_vc;
      s2_lossless      <= s1_lossless;
      s2_credit        <= s1_credit;
      s2_no_buffer     <= admit.no_buffer;
      s2_len           <= admit.lookup_len + count_t'(uncommitted_match);
      s2_occupancy     <= occupancy[s1_class];
      s2_ll_credits    <= cfg.cls[s1_class].ll_credits;
      s2_alpha         <= cfg.cls[s1_class].alpha_exp;
      s2_beta          <= cfg.cls[s1_class].beta_exp;
      s2_free_positive <= free_signed > 0;
      s2_free          <= (free_signed > 0) ? count_t'(free_signed) : '0;
    end
  end

  // Verdict stage 3: compare
  assign s2_lossy_ok = s2_free_positive && (THRESH_W'(s2_len) < scale(
      s2_free, s2_alpha
  )) && (THRESH_W'(s2_occupancy) < scale(
      s2_free, s2_beta
  ));
  assign s2_lossless_ok = s2_occupancy < s2_ll_credits;
  assign s2_admit = !s2_no_buffer && (s2_lossless ? s2_lossless_ok : s2_lossy_ok);

  // An abort here may belong to a cell in stage 1, but then the stage 2 cell
  // was killed already when that cell started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
      verdict_live  <= 1'b0;
    end else begin
      verdict_valid <= s2_valid;
      verdict_live  <= s2_valid && !s2_killed && !abort_live;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      verdict_admit    <= s2_admit;
      verdict_queue    <= s2_queue;
      verdict_class    <= s2_class;
      verdict_lossless <= s2_lossless;
      verdict_credit   <= s2_credit;
      verdict_vc       <= s2_vc;
      verdict_epoch    <= epoch;
    end
  end

  assign admit.verdict_valid    = verdict_live;
  assign admit.verdict_admit    = verdict_admit;
  assign admit.verdict_lossless = verdict_lossless;
  assign admit.verdict_credit   = verdict_credit;
  assign admit.verdict_vc       = verdict_vc;
  assign admit.verdict_epoch    = verdict_epoch;

  // A killed cell returned its credit with the abort
  assign refusal_credit         = verdict_live && !verdict_admit && verdict_credit;

  // The buffer's free record leaves its priority multiplexer late in the
  // cycle, so we take it into flops before it reaches the counters and the
  // credit return.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_valid <= 1'b0;
    end else begin
      freed_valid <= admit.free_valid;
    end
  end

  always_ff @(posedge clk) begin
    freed_class    <= admit.free_class;
    freed_lossless <= admit.free_lossless;
    freed_credit   <= admit.free_credit;
    freed_vc       <= admit.free_vc;
    freed_epoch    <= admit.free_epoch;
  end

  // Stored cells
  assign admitted_cell = verdict_live && verdict_admit;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      occupancy_inc[c] = admitted_cell && (verdict_class == class_t'(c));
      occupancy_dec[c] = 2'(freed_valid && (freed_class == class_t'(c)))
          + 2'(release_cell && (cell_class == class_t'(c)));
    end
  end

  assign lossy_inc = admitted_cell && !verdict_lossless;
  assign lossy_dec = 2'(freed_valid && !freed_lossless) + 2'(release_cell && !cell_lossless);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy      <= '0;
      lossy_stored   <= '0;
      lost_addresses <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        occupancy[c] <= occupancy[c] + count_t'(occupancy_inc[c]) - count_t'(occupancy_dec[c]);
      end
      lossy_stored <= lossy_stored + count_t'(lossy_inc) - count_t'(lossy_dec);
      if (admit.lost_valid && (lost_addresses != '1)) begin
        lost_addresses <= lost_addresses + 1'b1;
      end
    end
  end

  // Credits due this cycle. A free only returns a credit for a cell admitted
  // since the last rise of port_up, because the sender cleared its counts.
  // The epoch has already turned when a free taken in the cycle of a rise is
  // used, so that free is refused here as it was a cycle earlier.
  assign drop_credit = rx_cell.drop_credit_valid && cfg.cls[rx_cell.drop_credit_vc].lossless;
  assign free_credit = freed_valid && freed_credit && port_up_prev && (freed_epoch == epoch);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credit_in[c] = credit_in_t'(drop_credit && (rx_cell.drop_credit_vc == class_t'(c)))
          + credit_in_t'(refusal_credit && (verdict_vc == class_t'(c)))
          + credit_in_t'(abort_credit && (cell_vc == class_t'(c)))
          + credit_in_t'(free_credit && (freed_vc == class_t'(c)));
      advertise[c] = (port_rise && reserve_class[c]) ? pending_t'(cfg.cls[c].ll_credits) : '0;
    end
  end

  // Lowest class first: the return rate is far below one per cycle, so no
  // class waits long behind another.
  always_comb begin
    credit_any  = 1'b0;
    credit_pick = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (pending[c] != '0) begin
        credit_any  = 1'b1;
        credit_pick = class_t'(c);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credit_sent[c] = port_up && credit_any && (credit_pick == class_t'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= '0;
      rx_credit_valid <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pending[c] <= port_up ? pending[c] + advertise[c] + pending_t'(credit_in[c])
            - pending_t'(credit_sent[c]) : '0;
      end
      // A credit is never shown in a cycle where port_up is low
      rx_credit_valid <= port_up && port_up_next && credit_any;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_credit_vc <= '0;
    end else if (credit_any) begin
      rx_credit_vc <= credit_pick;
    end
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.admission <= '0;
    end else begin
      events.admission.rx_cell         <= admit.commit_valid;
      events.admission.rx_class        <= admit.commit_class;
      events.admission.congestion_drop <= verdict_valid && !verdict_admit && !verdict_lossless;
      events.admission.protocol_err    <= verdict_valid && !verdict_admit && verdict_lossless;
      events.admission.quarantine_drop <= 1'b0;
      events.admission.drop_class      <= verdict_class;
    end
  end

endmodule
