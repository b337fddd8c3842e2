// Formal harness of the 48-bit counters behind the APB front end. We drive
// free events on every port and free APB transfers to the counter space, and
// keep our own 48-bit count of one watched counter. A low-word read must
// return bits [31:0] of every event up to the cycle after its request, and a
// later high-word read of any counter must return bits [47:32] of the same
// count. Induction reaches counts past 2^32, which no bounded run from reset
// can, so the accumulator, flush and holding-register invariants below are
// asserted as well and carry the induction.
module mcq_csr_counters_formal
  import mcq_pkg::*;
#(
    parameter int unsigned WATCH_PORT  = 1,
    parameter int unsigned WATCH_GROUP = 2,
    parameter int unsigned WATCH_KIND  = 0
) (
    input logic clk,
    input logic rst_n,

    // APB4 master
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,

    // Registered events of every port
    input ingress_events_t   [NUM_PORTS-1:0] ingress,
    input admission_events_t [NUM_PORTS-1:0] admission,
    input buffer_events_t    [NUM_PORTS-1:0] buffer,
    input oq_events_t        [NUM_PORTS-1:0] oq,
    input egress_events_t    [NUM_PORTS-1:0] egress
);

  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned HIGH_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned KINDS = 8;
  localparam int unsigned GROUPS = NUM_CLASSES + 1;
  localparam int unsigned PORT_GROUP = NUM_CLASSES;
  localparam int unsigned WORDS = GROUPS * NUM_PORTS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned WATCH_WORD = WATCH_GROUP * NUM_PORTS + WATCH_PORT;
  localparam bit WATCH_FLUSH_DROPS = (WATCH_GROUP != PORT_GROUP) && (WATCH_KIND == 5);
  localparam bit WATCH_ECC = (WATCH_GROUP == PORT_GROUP) && (WATCH_KIND == 7);

  // Most events a counter takes in one cycle
  localparam int unsigned STEP_MAX = WATCH_FLUSH_DROPS ? (1 << FLUSH_COUNT_W) + 1 : WATCH_ECC ? 3 : 1;
  localparam int unsigned STEP_W = $clog2(STEP_MAX + 1);
  localparam int unsigned SINCE_W = 8;
  localparam int unsigned SINCE_MAX = (1 << SINCE_W) - 1;

  // Watched counter addresses
  localparam logic [APB_ADDR_W-1:0] WATCH_LOW = (WATCH_GROUP == PORT_GROUP) ?
      APB_ADDR_W'(32'h8000 + 8 * (8 * WATCH_PORT + WATCH_KIND)) :
      APB_ADDR_W'(32'h4000 + 8 * (64 * WATCH_PORT + 8 * WATCH_GROUP + WATCH_KIND));

  logic                  req_valid;
  logic                  req_commit;
  logic                  req_write;
  logic [APB_ADDR_W-1:2] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [           3:0] req_strb;
  logic                  rsp_valid;
  logic [APB_DATA_W-1:0] rsp_rdata;
  logic                  rsp_error;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  // The reset is in the first cycle only, so the reset register's input is
  // high throughout
  mcq_csr_apb u_apb (
      .clk       (clk),
      .rst_n     (rst_n),
      .next_rst_n(1'b1),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .req_valid (req_valid),
      .req_commit(req_commit),
      .req_write (req_write),
      .req_addr  (req_addr),
      .req_wdata (req_wdata),
      .req_strb  (req_strb),
      .rsp_valid (rsp_valid),
      .rsp_rdata (rsp_rdata),
      .rsp_error (rsp_error)
  );

  mcq_csr_counters u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .ingress  (ingress),
      .admission(admission),
      .buffer   (buffer),
      .oq       (oq),
      .egress   (egress),
      .req_valid(req_valid),
      .req_write(req_write),
      .req_addr (req_addr),
      .rsp_valid(rsp_valid),
      .rsp_rdata(rsp_rdata),
      .rsp_error(rsp_error)
  );

  // Reset in the first cycle only, and checks from the cycle after it
  logic started = 1'b0;
  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    armed   <= rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // APB rules: a transfer holds its address and direction until pready, and
  // only the counter space is addressed, because the register block that
  // answers the rest is not in this harness
  logic                  in_transfer;
  logic [APB_ADDR_W-1:0] held_paddr;
  logic                  held_pwrite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_transfer <= 1'b0;
    end else begin
      in_transfer <= psel && !pready;
    end
    held_paddr  <= paddr;
    held_pwrite <= pwrite;
  end

  always_comb begin
    if (rst_n && in_transfer) begin
      assume (psel && paddr == held_paddr && pwrite == held_pwrite);
    end
    if (psel) begin
      assume (paddr[15:14] != 2'b00);
    end
  end

  // Events of the watched counter in this cycle, from the counter table
  logic [STEP_W-1:0] step;

  localparam class_t WATCH_CLASS = class_t'(WATCH_GROUP % NUM_CLASSES);
  localparam int unsigned P = WATCH_PORT;

  always_comb begin
    step = '0;
    if (WATCH_GROUP == PORT_GROUP) begin
      case (WATCH_KIND)
        0: step = STEP_W'(ingress[P].crc_err);
        1: step = STEP_W'(ingress[P].framing_err);
        2: step = STEP_W'(ingress[P].class_err);
        3: step = STEP_W'(admission[P].protocol_err);
        4: step = STEP_W'(ingress[P].disabled_drop);
        5: step = STEP_W'(egress[P].credit_err);
        6: step = STEP_W'(egress[P].poison_drop);
        default:
        step = STEP_W'(buffer[P].ecc_corrected) + STEP_W'(buffer[P].ptr_corrected) +
            STEP_W'(oq[P].ecc_corrected);
      endcase
    end else begin
      case (WATCH_KIND)
        0: step = STEP_W'(admission[P].rx_cell && admission[P].rx_class == WATCH_CLASS);
        1: step = STEP_W'(egress[P].tx_cell && egress[P].tx_class == WATCH_CLASS);
        2: step = STEP_W'(admission[P].congestion_drop && admission[P].drop_class == WATCH_CLASS);
        3: step = STEP_W'(ingress[P].nodest_drop && ingress[P].nodest_class == WATCH_CLASS);
        4: step = STEP_W'(buffer[P].quarantine_drop && buffer[P].quarantine_class == WATCH_CLASS);
        5:
        step = (buffer[P].flush_class == WATCH_CLASS ? STEP_W'(buffer[P].flush_count) : '0) +
            STEP_W'(oq[P].flush_drop[WATCH_CLASS]) +
            STEP_W'(egress[P].flush_drop && egress[P].tx_class == WATCH_CLASS);
        6: step = STEP_W'(oq[P].poison_drop && oq[P].poison_class == WATCH_CLASS);
        default: step = '0;
      endcase
    end
  end

  // Reference count of every event so far, this cycle's excluded
  logic [COUNTER_W-1:0] total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total <= '0;
    end else begin
      total <= total + COUNTER_W'(step);
    end
  end

  // The transfer under way, taken from the request to the counter block
  logic                 pending;
  logic                 pending_low;
  logic                 pending_high;
  logic                 pending_watched;
  logic [COUNTER_W-1:0] pending_count;
  logic                 request_low;
  logic                 request_high;
  logic                 request_watched;
  logic                 request_mapped;

  assign request_mapped = (req_addr[15:14] == 2'b01 && 32'(req_addr[13:9]) < NUM_PORTS) ||
      (req_addr[15:14] == 2'b10 && req_addr[13:11] == '0 && 32'(req_addr[10:6]) < NUM_PORTS);
  assign request_low = request_mapped && !req_write && !req_addr[2];
  assign request_high = request_mapped && !req_write && req_addr[2];
  assign request_watched = ({req_addr, 2'b00} == WATCH_LOW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending         <= 1'b0;
      pending_low     <= 1'b0;
      pending_high    <= 1'b0;
      pending_watched <= 1'b0;
      pending_count   <= '0;
    end else if (req_valid) begin
      pending         <= 1'b1;
      pending_low     <= request_low;
      pending_high    <= request_high;
      pending_watched <= request_watched;
      pending_count   <= total + COUNTER_W'(step);
    end else if (pready) begin
      pending <= 1'b0;
    end
  end

  // What the holding register must hold: zero after reset, then the high
  // half of the last low-word read when that read was of the watched counter
  logic              hold_known;
  logic [HIGH_W-1:0] hold_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_known    <= 1'b1;
      hold_expected <= '0;
    end else if (rsp_valid && !req_valid && pending && pending_low) begin
      hold_known    <= pending_watched;
      hold_expected <= pending_count[COUNTER_W-1:APB_DATA_W];
    end
  end

  // Results at the APB pins
  always_comb begin
    if (armed) begin
      low_word_is_count :
      assert (!(pready && pending && pending_low && pending_watched) ||
          (prdata == pending_count[APB_DATA_W-1:0] && !pslverr));
    end
  end

  always_comb begin
    if (armed) begin
      high_word_is_held :
      assert (!(pready && pending && pending_high && hold_known) ||
          (prdata == APB_DATA_W'(hold_expected) && !pslverr));
    end
  end

  // Invariants for the induction. The newest copy of the watched word is in
  // the write stage, or is zero while a first flush of it is in the add
  // stage, or else is in the RAM once the word has been written.
  logic [COUNTER_W-1:0] stored;
  logic [COUNTER_W-1:0] in_add;
  logic [COUNTER_W-1:0] accumulated;
  logic                 watch_flush;
  logic                 watch_in_write;
  logic                 watch_in_add;
  logic [   WORD_W-1:0] walk_index;
  logic [   WORD_W-1:0] walk_distance;
  logic [  SINCE_W-1:0] since;
  logic [  SINCE_W-1:0] steals;

  assign watch_in_write = u_counters.write_valid && u_counters.write_index == WORD_W'(WATCH_WORD);
  assign watch_in_add = u_counters.add_valid && u_counters.add_index == WORD_W'(WATCH_WORD);
  assign watch_flush = u_counters.flush_valid && u_counters.flush_index == WORD_W'(WATCH_WORD);

  always_comb begin
    if (watch_in_write) begin
      stored = u_counters.write_value[WATCH_KIND];
    end else if (watch_in_add && 2'(u_counters.add_source) == 2'd3) begin
      stored = '0;
    end else if (u_counters.word_ready[WATCH_WORD]) begin
      stored = u_counters.u_ram.g_model.memory[WATCH_WORD][WATCH_KIND*COUNTER_W+:COUNTER_W];
    end else begin
      stored = '0;
    end
    in_add = watch_in_add ? COUNTER_W'(u_counters.add_acc[WATCH_KIND]) : '0;
  end

  if (WATCH_GROUP == PORT_GROUP && WATCH_KIND == 7) begin : g_ecc
    assign accumulated =
        COUNTER_W'(u_counters.g_port[WATCH_PORT].u_acc.g_port_kind[WATCH_KIND].g_ecc.count);
  end else if (WATCH_GROUP == PORT_GROUP) begin : g_port_kind
    assign accumulated =
        COUNTER_W'(u_counters.g_port[WATCH_PORT].u_acc.g_port_kind[WATCH_KIND].g_count.count);
  end else if (WATCH_KIND == 5) begin : g_flush
    assign accumulated = COUNTER_W'(
        u_counters.g_port[WATCH_PORT].u_acc.g_class[WATCH_GROUP].g_kind[WATCH_KIND].g_flush.count);
  end else begin : g_class_kind
    assign accumulated = COUNTER_W'(
        u_counters.g_port[WATCH_PORT].u_acc.g_class[WATCH_GROUP].g_kind[WATCH_KIND].g_count.count);
  end

  always_comb begin
    if (armed) begin
      count_is_split : assert (total == stored + in_add + accumulated);
    end
  end

  always_comb begin
    if (armed) begin
      hold_matches : assert (!hold_known || u_counters.high_hold == hold_expected);
    end
  end

  // A low-word read in the pipeline is the transfer the harness holds
  logic apb_in_flush;
  logic apb_in_add;
  logic apb_in_write;

  assign apb_in_flush = u_counters.flush_valid && u_counters.flush_apb;
  assign apb_in_add   = u_counters.add_valid && u_counters.add_apb;
  assign apb_in_write = u_counters.write_valid && u_counters.write_apb;

  always_comb begin
    if (armed) begin
      pending_while_busy : assert (pending == (2'(u_apb.state) != 2'd0 && !req_valid));
      one_read_in_pipeline : assert (32'(apb_in_flush) + 32'(apb_in_add) + 32'(apb_in_write) <= 1);
      read_is_pending :
      assert (!(apb_in_flush || apb_in_add || apb_in_write) || (pending && pending_low && !pready));
      flush_is_watched :
      assert (!apb_in_flush || pending_watched == (
          u_counters.flush_index == WORD_W'(WATCH_WORD) && 32'(u_counters.flush_kind) == WATCH_KIND));
      add_is_watched :
      assert (!apb_in_add || pending_watched == (
          u_counters.add_index == WORD_W'(WATCH_WORD) && 32'(u_counters.add_kind) == WATCH_KIND));
      write_is_watched :
      assert (!apb_in_write || pending_watched == (
          u_counters.write_index == WORD_W'(WATCH_WORD) && 32'(u_counters.write_kind) == WATCH_KIND));
    end
  end

  // Cycles since the watched word was last flushed, and APB slots taken in
  // them. The walk reaches the word within WORDS - 1 free slots, and APB
  // flushes are at least three cycles apart, so the gap stays below 1.5
  // WORDS and the accumulator cannot overflow.
  assign walk_index = WORD_W'(32'(u_counters.walk_group) * NUM_PORTS + 32'(u_counters.walk_port));
  assign walk_distance = (walk_index <= WORD_W'(WATCH_WORD)) ? WORD_W'(WATCH_WORD) - walk_index :
      WORD_W'(WORDS - 32'(walk_index) + WATCH_WORD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since  <= SINCE_W'(1);
      steals <= '0;
    end else if (watch_flush) begin
      since  <= SINCE_W'(1);
      steals <= SINCE_W'(u_counters.apb_take);
    end else begin
      since  <= (since == SINCE_W'(SINCE_MAX)) ? since : since + 1'b1;
      steals <= (steals == SINCE_W'(SINCE_MAX)) ? steals : steals + SINCE_W'(u_counters.apb_take);
    end
  end

  always_comb begin
    if (armed) begin
      walk_in_range :
      assert (32'(u_counters.walk_port) < NUM_PORTS && 32'(u_counters.walk_group) < GROUPS);
    end
  end

  always_comb begin
    if (armed) begin
      gap_follows_walk :
      assert (watch_flush || 32'(since) <= WORDS - 1 - 32'(walk_distance) + 32'(steals) + 1);
    end
  end

  always_comb begin
    if (armed) begin
      steals_spaced : assert (3 * 32'(steals) <= 32'(since) + 2);
    end
  end

  always_comb begin
    if (armed) begin
      accumulator_within_gap : assert (accumulated <= COUNTER_W'(since) * COUNTER_W'(STEP_MAX));
    end
  end

  // Reachability of a low read and a high read of the watched counter
  cover_low_then_high :
  cover property (@(posedge clk) armed && pready && pending && pending_high && hold_known &&
      hold_expected == '0 && total != '0);

endmodule
