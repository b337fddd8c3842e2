// Ingress port testbench: random receive streams against a reference model
module mcq_ingress_port_tb;
  import mcq_pkg::*;

  // Pin to cell interface delay of the port
  localparam int unsigned LATENCY = 2;
  localparam int unsigned HEADER_BYTES = HDR_CRC_MSG_W / 8;
  localparam int unsigned WORDS = DATA_W / 32;

  // Ends a failing run with a non-zero exit status and no trailing output
  import "DPI-C" function void exit(int code);

  typedef enum int {
    ITEM_GOOD,
    ITEM_CRC,
    ITEM_SHORT,
    ITEM_LONG,
    ITEM_CUT,
    ITEM_STRAY,
    ITEM_ONE_BEAT,
    ITEM_WRONG_VC
  } item_e;

  typedef enum int {
    MODEL_IDLE,
    MODEL_IN_CELL,
    MODEL_HUNT
  } model_state_e;

  typedef struct packed {
    logic              sop;
    logic              eop;
    class_t            vc;
    logic [DATA_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0][CLASS_W-1:0] class_map;
    class_mask_t                         class_enable;
    class_mask_t                         lossless;
  } port_view_t;

  // info is as shown with the first beat, and final_fanout as shown with the
  // last, after outputs that went down during the cell were removed
  typedef struct packed {
    cell_info_t                   info;
    port_mask_t                   final_fanout;
    logic [BEATS-1:0][DATA_W-1:0] data;
    logic [BEATS-1:0][31:0]       edge_number;
    int unsigned                  beats;
    logic                         aborted;
    logic [31:0]                  abort_edge;
  } cell_record_t;

  // Counted outcomes
  typedef struct packed {
    int unsigned crc;
    int unsigned framing;
    int unsigned class_err;
    int unsigned disabled;
    int unsigned nodest;
    int unsigned credits;
    int unsigned forwarded;
    int unsigned aborted;
  } tally_t;

  logic                clk;
  logic                rst_n;
  port_t               port_id;
  logic                rx_valid;
  logic                rx_sop;
  logic                rx_eop;
  class_t              rx_vc;
  logic   [DATA_W-1:0] rx_data;

  mcq_cfg_if cfg ();
  mcq_cell_if rx_cell ();
  mcq_event_if events ();

  mcq_ingress_port u_dut (
      .clk     (clk),
      .port_id (port_id),
      .rst_n   (rst_n),
      .rx_valid(rx_valid),
      .rx_sop  (rx_sop),
      .rx_eop  (rx_eop),
      .rx_vc   (rx_vc),
      .rx_data (rx_data),
      .cfg     (cfg.unit),
      .rx_cell (rx_cell.port),
      .events  (events.ingress_port)
  );

  // Other units' event fields are not driven in this bench
  assign events.admission = '0;
  assign events.buffer    = '0;
  assign events.oq        = '0;
  assign events.egress    = '0;

  // Run control
  string               seed_name;
  int unsigned         run_cycles;
  int unsigned         edge_count;
  bit                  passed;
  logic         [15:0] crc_table             [256];

  // Stimulus
  beat_t               pending               [  $];
  int unsigned         idle_percent;
  int unsigned         mode_left;
  int unsigned         reset_left;
  int unsigned         next_reset;
  int unsigned         resets_done;
  bit                  start_after_reset;
  port_mask_t          port_up;
  port_view_t          view;
  port_mask_t          sending_fanout;

  // Pin values of the previous edge, for the model
  bit                  prev_rst_n;
  bit                  prev_valid;
  beat_t               prev_beat;
  port_mask_t          prev_port_up;
  port_view_t          prev_view;
  int unsigned         prev_edge;

  // Reference model
  model_state_e        model_state;
  int unsigned         model_beat;
  bit                  model_forwarding;
  cell_record_t        model_cell;
  cell_record_t        expected_cells        [  $];
  class_t              expected_credits      [  $];
  class_t              expected_nodest       [  $];
  tally_t              expected;

  // Monitor
  bit                  seen_in_cell;
  cell_record_t        seen_cell;
  tally_t              seen;

  // Coverage of causes
  int unsigned         cover_mcast_forwarded;
  int unsigned         cover_class_disabled;
  int unsigned         cover_class_vc;
  int unsigned         cover_nodest_range;
  int unsigned         cover_nodest_down;
  int unsigned         cover_nodest_fanout;
  int unsigned         cover_back_to_back;
  int unsigned         cover_gaps_in_cell;
  int unsigned         cover_up_fell_in_cell;
  int unsigned         cover_fanout_narrowed;
  int unsigned         cover_fanout_emptied;
  int unsigned         last_sop_edge;

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name(), reason);
    exit(1);
  endtask

  function automatic string test_name();
    return $sformatf("ingress_port_p%0d", NUM_PORTS);
  endfunction

  // Random helpers
  function automatic bit chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < WORDS; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // Reference CRC, byte-wise with a table, MSB first
  function automatic void build_crc_table();
    logic [15:0] value;
    for (int b = 0; b < 256; b++) begin
      value = 16'(b) << 8;
      for (int i = 0; i < 8; i++) value = value[15] ? (value << 1) ^ 16'h1021 : value << 1;
      crc_table[b] = value;
    end
  endfunction

  function automatic logic [15:0] reference_crc(logic [HDR_W-1:0] header);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int k = 0; k < HEADER_BYTES; k++) begin
      value = (value << 8) ^ crc_table[value[15:8]^header[k*8+:8]];
    end
    return value;
  endfunction

  // Configuration
  function automatic void randomize_view();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      view.class_map[c] = chance(40) ? class_t'(c) : class_t'($urandom());
      view.class_enable[c] = !chance(12);
      view.lossless[c] = chance(50);
    end
  endfunction

  // Each configuration array is assigned whole, once, because Verilator 5.052
  // has dropped element-wise nonblocking updates made in loops
  task automatic drive_config();
    global_cfg_t global_view;
    class_cfg_t [NUM_CLASSES-1:0] class_view;
    port_cfg_t [NUM_PORTS-1:0] port_view;
    global_view = cfg.glb;
    class_view = cfg.cls;
    port_view = cfg.port;
    global_view.class_enable = view.class_enable;
    for (int c = 0; c < NUM_CLASSES; c++) class_view[c].lossless = view.lossless[c];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == int'(port_id)) port_view[p].class_map = view.class_map;
      else port_view[p].class_map = $bits(view.class_map)'($urandom());
    end
    cfg.glb  <= global_view;
    cfg.cls  <= class_view;
    cfg.port <= port_view;
  endtask

  // Stimulus items
  function automatic logic [DATA_W-1:0] make_header_beat(output class_t vc);
    logic [DATA_W-1:0] data;
    logic [HDR_W-1:0] header;
    class_t mapped;
    port_mask_t up_ports;
    data = random_data();
    header = data[HDR_W-1:0];
    header[HDR_TYPE_BIT] = chance(30);
    if (header[HDR_TYPE_BIT]) begin
      if (chance(10)) begin
        header[HDR_FANOUT_LSB+:HDR_FANOUT_W] = '0;
        if (chance(50) && NUM_PORTS < HDR_FANOUT_W) header[HDR_FANOUT_LSB+HDR_FANOUT_W-1] = 1'b1;
      end else if (chance(30)) begin
        header[HDR_FANOUT_LSB+:HDR_FANOUT_W] = '0;
        header[HDR_FANOUT_LSB+($urandom()%NUM_PORTS)] = 1'b1;
      end
    end else begin
      up_ports = port_up;
      header[HDR_DEST_LSB+:HDR_DEST_W] = HDR_DEST_W'($urandom() % NUM_PORTS);
      if (chance(20)) header[HDR_DEST_LSB+:HDR_DEST_W] = HDR_DEST_W'($urandom());
      else if (up_ports != '0) begin
        for (int tries = 0; tries < 8; tries++) begin
          if (up_ports[header[HDR_DEST_LSB+:PORT_W]]) break;
          header[HDR_DEST_LSB+:HDR_DEST_W] = HDR_DEST_W'($urandom() % NUM_PORTS);
        end
      end
    end
    mapped = view.class_map[header[HDR_CLASS_LSB+:CLASS_W]];
    vc = mapped;
    header[HDR_CRC_LSB+:HDR_CRC_W] = reference_crc(header);
    data[HDR_W-1:0] = header;
    return data;
  endfunction

  function automatic void push_beat(logic sop, logic eop, class_t vc, logic [DATA_W-1:0] data);
    beat_t beat;
    beat.sop  = sop;
    beat.eop  = eop;
    beat.vc   = vc;
    beat.data = data;
    pending.push_back(beat);
  endfunction

  function automatic void add_good_cell();
    class_t vc;
    logic [DATA_W-1:0] head;
    head = make_header_beat(vc);
    push_beat(1'b1, 1'b0, vc, head);
    for (int b = 1; b < BEATS; b++) push_beat(1'b0, b == BEATS - 1, vc, random_data());
  endfunction

  function automatic void add_item();
    item_e kind;
    class_t vc;
    logic [DATA_W-1:0] head;
    int unsigned roll;
    int unsigned count;
    roll = $urandom() % 100;
    kind = roll < 55 ? ITEM_GOOD : roll < 62 ? ITEM_CRC : roll < 68 ? ITEM_SHORT :
           roll < 74 ? ITEM_LONG : roll < 80 ? ITEM_CUT : roll < 85 ? ITEM_STRAY :
           roll < 90 ? ITEM_ONE_BEAT : ITEM_WRONG_VC;
    head = make_header_beat(vc);
    case (kind)
      ITEM_GOOD: begin
        push_beat(1'b1, 1'b0, vc, head);
        push_beat(1'b0, 1'b0, class_t'($urandom()), random_data());
        push_beat(1'b0, 1'b0, class_t'($urandom()), random_data());
        push_beat(1'b0, 1'b1, class_t'($urandom()), random_data());
      end
      ITEM_CRC: begin
        count = 1 + $urandom() % 3;
        for (int k = 0; k < int'(count); k++) head[$urandom()%HDR_W] ^= 1'b1;
        push_beat(1'b1, 1'b0, vc, head);
        for (int b = 1; b < BEATS; b++) push_beat(1'b0, b == BEATS - 1, vc, random_data());
      end
      ITEM_WRONG_VC: begin
        push_beat(1'b1, 1'b0, class_t'($urandom()), head);
        for (int b = 1; b < BEATS; b++) push_beat(1'b0, b == BEATS - 1, vc, random_data());
      end
      ITEM_SHORT: begin
        count = 1 + $urandom() % 2;
        push_beat(1'b1, 1'b0, vc, head);
        for (int b = 1; b <= int'(count); b++) push_beat(1'b0, b == int'(count), vc, random_data());
      end
      ITEM_LONG: begin
        push_beat(1'b1, 1'b0, vc, head);
        for (int b = 1; b < BEATS; b++) push_beat(1'b0, 1'b0, vc, random_data());
        count = $urandom() % 3;
        for (int b = 0; b < int'(count); b++) push_beat(1'b0, chance(30), vc, random_data());
      end
      ITEM_CUT: begin
        count = $urandom() % BEATS;
        push_beat(1'b1, 1'b0, vc, head);
        for (int b = 1; b <= int'(count); b++) push_beat(1'b0, 1'b0, vc, random_data());
        if (chance(25)) begin
          head = make_header_beat(vc);
          push_beat(1'b1, 1'b1, vc, head);
        end
      end
      ITEM_STRAY: begin
        count = 1 + $urandom() % 3;
        for (int b = 0; b < int'(count); b++) push_beat(1'b0, chance(30), vc, random_data());
      end
      default: begin
        push_beat(1'b1, 1'b1, vc, head);
      end
    endcase
  endfunction

  // Reference model, written from the receive rules of the port
  function automatic void model_kill(int unsigned edge_number);
    if (model_forwarding) begin
      model_cell.aborted = 1'b1;
      model_cell.abort_edge = edge_number + LATENCY;
      expected_cells.push_back(model_cell);
      expected.aborted++;
    end
    model_forwarding = 1'b0;
  endfunction

  function automatic void model_start(class_t vc, logic [DATA_W-1:0] data, port_mask_t up,
                                      port_view_t config_view, int unsigned edge_number);
    logic [HDR_W-1:0] header;
    class_t mapped;
    logic lossless;
    logic [HDR_DEST_W-1:0] dest;
    port_mask_t fanout;
    bit verdict_drop;
    header = data[HDR_W-1:0];
    mapped = config_view.class_map[header[HDR_CLASS_LSB+:CLASS_W]];
    lossless = config_view.lossless[mapped];
    dest = header[HDR_DEST_LSB+:HDR_DEST_W];
    fanout = header[HDR_FANOUT_LSB+:NUM_PORTS] & up;
    model_state = MODEL_IN_CELL;
    model_beat = 1;
    model_forwarding = 1'b0;
    verdict_drop = 1'b1;
    if (!up[port_id]) begin
      expected.disabled++;
      verdict_drop = 1'b0;
    end else if (reference_crc(header) != header[HDR_CRC_LSB+:HDR_CRC_W]) begin
      expected.crc++;
    end else if (!config_view.class_enable[mapped]) begin
      expected.class_err++;
      cover_class_disabled++;
    end else if (lossless && mapped != vc) begin
      expected.class_err++;
      cover_class_vc++;
    end else if (header[HDR_TYPE_BIT] && fanout == '0) begin
      expected.nodest++;
      expected_nodest.push_back(mapped);
      cover_nodest_fanout++;
    end else if (!header[HDR_TYPE_BIT] && int'(dest) >= NUM_PORTS) begin
      expected.nodest++;
      expected_nodest.push_back(mapped);
      cover_nodest_range++;
    end else if (!header[HDR_TYPE_BIT] && !up[dest[PORT_W-1:0]]) begin
      expected.nodest++;
      expected_nodest.push_back(mapped);
      cover_nodest_down++;
    end else begin
      verdict_drop = 1'b0;
      model_forwarding = 1'b1;
      model_cell = '0;
      model_cell.info.mcast = header[HDR_TYPE_BIT];
      model_cell.info.dest = dest[PORT_W-1:0];
      model_cell.info.fanout = fanout;
      model_cell.final_fanout = fanout;
      model_cell.info.tclass = mapped;
      model_cell.info.vc = vc;
      model_cell.info.lossless = lossless;
      model_cell.data[0] = data;
      model_cell.edge_number[0] = edge_number + LATENCY;
      model_cell.beats = 1;
    end
    if (verdict_drop) begin
      expected_credits.push_back(vc);
      expected.credits++;
    end
  endfunction

  function automatic void model_beat_in(beat_t beat, port_mask_t up, port_view_t config_view,
                                        int unsigned edge_number);
    if (beat.sop) begin
      // One framing error per offending beat
      if (model_state == MODEL_IN_CELL) begin
        expected.framing++;
        model_kill(edge_number);
      end else if (beat.eop) begin
        expected.framing++;
      end
      if (beat.eop) begin
        if (up[port_id]) begin
          expected_credits.push_back(beat.vc);
          expected.credits++;
        end
        model_state = MODEL_IDLE;
      end else begin
        model_start(beat.vc, beat.data, up, config_view, edge_number);
      end
    end else begin
      case (model_state)
        MODEL_IDLE: begin
          expected.framing++;
          model_state = MODEL_HUNT;
        end
        MODEL_IN_CELL: begin
          if (model_beat == BEATS - 1 && beat.eop) begin
            if (model_forwarding) begin
              model_cell.data[model_beat] = beat.data;
              model_cell.edge_number[model_beat] = edge_number + LATENCY;
              model_cell.beats++;
              expected_cells.push_back(model_cell);
              expected.forwarded++;
              if (model_cell.info.mcast) cover_mcast_forwarded++;
              if (model_cell.info.mcast && model_cell.final_fanout != model_cell.info.fanout) begin
                cover_fanout_narrowed++;
                if (model_cell.final_fanout == '0) cover_fanout_emptied++;
              end
              if (!up[port_id]) cover_up_fell_in_cell++;
            end
            model_forwarding = 1'b0;
            model_state = MODEL_IDLE;
          end else if (model_beat == BEATS - 1 || beat.eop) begin
            expected.framing++;
            model_kill(edge_number);
            model_state = beat.eop ? MODEL_IDLE : MODEL_HUNT;
          end else begin
            if (model_forwarding) begin
              model_cell.data[model_beat] = beat.data;
              model_cell.edge_number[model_beat] = edge_number + LATENCY;
              model_cell.beats++;
            end
            model_beat++;
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void model_reset();
    model_state = MODEL_IDLE;
    model_forwarding = 1'b0;
  endfunction

  // Monitor
  task automatic compare_cell(cell_record_t got);
    cell_record_t want;
    if (expected_cells.size() == 0) begin
      fail($sformatf("unexpected cell at edge %0d", edge_count));
    end
    want = expected_cells.pop_front();
    if (got.aborted != want.aborted || got.beats != want.beats) begin
      fail($sformatf(
           "cell at edge %0d: aborted %0d after %0d beats, expected aborted %0d after %0d",
           edge_count,
           got.aborted,
           got.beats,
           want.aborted,
           want.beats
           ));
    end
    if (got.info != want.info) begin
      fail($sformatf("cell info %h, expected %h", got.info, want.info));
    end
    if (!want.aborted && got.final_fanout != want.final_fanout) begin
      fail($sformatf(
           "fanout %h at the last beat (edge %0d), expected %h",
           got.final_fanout,
           edge_count,
           want.final_fanout
           ));
    end
    for (int b = 0; b < int'(want.beats); b++) begin
      if (got.data[b] != want.data[b])
        fail($sformatf("beat %0d data differs at edge %0d", b, edge_count));
      if (got.edge_number[b] != want.edge_number[b]) begin
        fail($sformatf(
             "beat %0d seen at edge %0d, expected %0d", b, got.edge_number[b], want.edge_number[b]
             ));
      end
    end
    if (want.aborted && got.abort_edge != want.abort_edge) begin
      fail($sformatf("abort at edge %0d, expected %0d", got.abort_edge, want.abort_edge));
    end
  endtask

  task automatic monitor_edge();
    class_t want_class;
    if (!prev_rst_n) begin
      if (rx_cell.beat_valid || rx_cell.abort || rx_cell.drop_credit_valid || events.ingress != '0) begin
        fail($sformatf("activity on the cell interface during reset at edge %0d", edge_count));
      end
    end

    // Abort first, it belongs to the cell before a coinciding first beat
    if (rx_cell.abort) begin
      if (!seen_in_cell) fail($sformatf("abort outside a cell at edge %0d", edge_count));
      seen_cell.aborted = 1'b1;
      seen_cell.abort_edge = edge_count;
      seen.aborted++;
      compare_cell(seen_cell);
      seen_in_cell = 1'b0;
    end
    if (rx_cell.beat_valid) begin
      if (rx_cell.beat_sop) begin
        if (seen_in_cell) fail($sformatf("first beat inside a cell at edge %0d", edge_count));
        seen_cell = '0;
        seen_cell.info = rx_cell.info;
        seen_in_cell = 1'b1;
        if (edge_count == last_sop_edge + BEATS) cover_back_to_back++;
        last_sop_edge = edge_count;
      end else if (!seen_in_cell) begin
        fail($sformatf("beat outside a cell at edge %0d", edge_count));
      end
      if (seen_cell.beats >= BEATS) fail($sformatf("fifth beat at edge %0d", edge_count));
      seen_cell.final_fanout = rx_cell.info.fanout;
      seen_cell.data[seen_cell.beats] = rx_cell.beat_data;
      seen_cell.edge_number[seen_cell.beats] = edge_count;
      seen_cell.beats++;
      if (rx_cell.beat_eop) begin
        seen.forwarded++;
        compare_cell(seen_cell);
        seen_in_cell = 1'b0;
      end
    end

    // Credits and events in order
    if (rx_cell.drop_credit_valid) begin
      seen.credits++;
      if (expected_credits.size() == 0)
        fail($sformatf("unexpected credit at edge %0d", edge_count));
      want_class = expected_credits.pop_front();
      if (rx_cell.drop_credit_vc != want_class) begin
        fail($sformatf("credit on vc %0d, expected %0d", rx_cell.drop_credit_vc, want_class));
      end
    end
    if (events.ingress.nodest_drop) begin
      seen.nodest++;
      if (expected_nodest.size() == 0) fail($sformatf("unexpected nodest at edge %0d", edge_count));
      want_class = expected_nodest.pop_front();
      if (events.ingress.nodest_class != want_class) begin
        fail($sformatf("nodest class %0d, expected %0d", events.ingress.nodest_class, want_class));
      end
    end
    if (events.ingress.crc_err) seen.crc++;
    if (events.ingress.framing_err) seen.framing++;
    if (events.ingress.class_err) seen.class_err++;
    if (events.ingress.disabled_drop) seen.disabled++;
  endtask

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Setup
  initial begin
    int unsigned seed;
    seed = 32'h811C9DC5;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 200000;
    for (int k = 0; k < seed_name.len(); k++) begin
      seed = (seed ^ 32'(seed_name.getc(k))) * 32'h0100_0193;
    end
    void'($urandom(seed));
    build_crc_table();

    port_id = port_t'($urandom() % NUM_PORTS);
    port_up = '1;
    sending_fanout = '0;
    randomize_view();
    cfg.glb = '0;
    cfg.cls = '0;
    cfg.port = '0;
    cfg.port_up = port_up;
    drive_config();
    rst_n = 1'b0;
    rx_valid = 1'b0;
    rx_sop = 1'b0;
    rx_eop = 1'b0;
    rx_vc = '0;
    rx_data = '0;
    reset_left = 4;
    next_reset = 3000 + $urandom() % 20000;
    idle_percent = 20;
    mode_left = 1000;
    prev_rst_n = 1'b0;
    prev_valid = 1'b0;
    edge_count = 0;
    last_sop_edge = 0;
    model_reset();
    $display("%s seed %s port %0d cycles %0d", test_name(), seed_name, port_id, run_cycles);
  end

  // One edge: monitor, model, then the next pin values
  task automatic edge_step();
    beat_t beat;
    bit drive_beat;
    edge_count++;

    if (edge_count > 1) monitor_edge();

    // A forwarded cell loses every output that is down in a cycle of the
    // cell, idle cycles and its last beat included
    if (prev_rst_n && rst_n && model_forwarding && model_state == MODEL_IN_CELL)
      model_cell.final_fanout &= prev_port_up;

    // The port takes a beat when core reset is off at its edge and the next
    if (prev_valid && prev_rst_n && rst_n)
      model_beat_in(prev_beat, prev_port_up, prev_view, prev_edge);
    if (!rst_n) begin
      model_reset();
      seen_in_cell = 1'b0;
    end
    prev_rst_n = rst_n;
    prev_valid = rx_valid;
    prev_beat.sop = rx_sop;
    prev_beat.eop = rx_eop;
    prev_beat.vc = rx_vc;
    prev_beat.data = rx_data;
    prev_port_up = cfg.port_up;
    prev_view.class_map = cfg.port[port_id].class_map;
    prev_view.class_enable = cfg.glb.class_enable;
    for (int c = 0; c < NUM_CLASSES; c++) prev_view.lossless[c] = cfg.cls[c].lossless;
    prev_edge = edge_count;

    // Traffic mode
    if (mode_left == 0) begin
      case ($urandom() % 4)
        0: idle_percent = 0;
        1: idle_percent = 10;
        2: idle_percent = 40;
        default: idle_percent = 80;
      endcase
      mode_left = 500 + $urandom() % 3000;
    end else begin
      mode_left--;
    end

    // Core reset pulses in mid-traffic
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) start_after_reset = 1'b1;
    end else if (edge_count == next_reset && edge_count < run_cycles) begin
      reset_left = 1 + $urandom() % 4;
      resets_done++;
      next_reset = edge_count + 5000 + $urandom() % 30000;
    end
    rst_n <= reset_left == 0;

    // Port state and configuration
    if (!port_up[port_id]) begin
      if (chance(2)) port_up[port_id] = 1'b1;
    end else if ($urandom() % 1000 == 0) begin
      port_up[port_id] = 1'b0;
    end
    if (chance(1)) port_up[$urandom()%NUM_PORTS] = chance(70);
    // Now and then an output of the multicast cell being sent goes down
    if (sending_fanout != '0 && pending.size() > 0 && !pending[0].sop && chance(2)) begin
      int unsigned pick;
      pick = $urandom() % NUM_PORTS;
      for (int k = 0; k < NUM_PORTS && !sending_fanout[pick]; k++) pick = (pick + 1) % NUM_PORTS;
      port_up[pick] = 1'b0;
    end
    cfg.port_up <= port_up;
    if ($urandom() % 2000 == 0) begin
      randomize_view();
      drive_config();
    end

    // Next beat
    if (edge_count >= run_cycles) begin
      drive_beat = 1'b0;
    end else if (start_after_reset && reset_left == 0) begin
      // Start a clean cell in the first cycle after reset
      start_after_reset = 1'b0;
      pending.delete();
      add_good_cell();
      drive_beat = 1'b1;
    end else begin
      drive_beat = !chance(idle_percent);
    end
    if (drive_beat) begin
      if (pending.size() == 0) add_item();
      beat = pending.pop_front();
      if (beat.sop) begin
        sending_fanout = beat.data[HDR_TYPE_BIT] ? beat.data[HDR_FANOUT_LSB+:NUM_PORTS] : '0;
      end
      rx_valid <= 1'b1;
      rx_sop   <= beat.sop;
      rx_eop   <= beat.eop;
      rx_vc    <= beat.vc;
      rx_data  <= beat.data;
    end else begin
      // Idle pins carry noise, which the port must ignore
      if (pending.size() > 0 && !pending[0].sop) cover_gaps_in_cell++;
      rx_valid <= 1'b0;
      rx_sop   <= chance(50);
      rx_eop   <= chance(50);
      rx_vc    <= class_t'($urandom());
      rx_data  <= random_data();
    end

    if (edge_count == run_cycles + 20) finish_run();
  endtask

  initial begin
    @(posedge clk);
    forever begin
      edge_step();
      @(posedge clk);
    end
  end

  // Watchdog
  initial begin
    wait (run_cycles != 0);
    repeat (run_cycles + 1000) @(posedge clk);
    fail("watchdog");
  end

  task automatic finish_run();
    if (expected_cells.size() != 0)
      fail($sformatf("%0d expected cells not seen", expected_cells.size()));
    if (expected_credits.size() != 0)
      fail($sformatf("%0d expected credits not seen", expected_credits.size()));
    if (expected_nodest.size() != 0)
      fail($sformatf("%0d expected nodest events not seen", expected_nodest.size()));
    if (seen != expected) begin
      fail($sformatf(
           "counts crc %0d/%0d framing %0d/%0d class %0d/%0d disabled %0d/%0d nodest %0d/%0d credits %0d/%0d forwarded %0d/%0d aborted %0d/%0d (seen/expected)",
           seen.crc,
           expected.crc,
           seen.framing,
           expected.framing,
           seen.class_err,
           expected.class_err,
           seen.disabled,
           expected.disabled,
           seen.nodest,
           expected.nodest,
           seen.credits,
           expected.credits,
           seen.forwarded,
           expected.forwarded,
           seen.aborted,
           expected.aborted
           ));
    end
    $display("forwarded %0d (multicast %0d, back to back %0d) aborted %0d credits %0d",
             seen.forwarded, cover_mcast_forwarded, cover_back_to_back, seen.aborted, seen.credits);
    $display("crc %0d framing %0d class %0d (disabled %0d, vc %0d) disabled drops %0d", seen.crc,
             seen.framing, seen.class_err, cover_class_disabled, cover_class_vc, seen.disabled);
    $display("nodest %0d (range %0d, port down %0d, fanout %0d) resets %0d, port fell in cell %0d",
             seen.nodest, cover_nodest_range, cover_nodest_down, cover_nodest_fanout, resets_done,
             cover_up_fell_in_cell);
    $display("idle cycles inside cells %0d, multicast fanout narrowed in cell %0d (emptied %0d)",
             cover_gaps_in_cell, cover_fanout_narrowed, cover_fanout_emptied);

    // Every rule must have been exercised
    if (seen.forwarded == 0 || cover_mcast_forwarded == 0 || seen.aborted == 0 ||
        seen.credits == 0 || seen.crc == 0 || seen.framing == 0 || cover_class_disabled == 0 ||
        cover_class_vc == 0 || seen.disabled == 0 || cover_nodest_down == 0 ||
        cover_nodest_fanout == 0 || (NUM_PORTS < 32 && cover_nodest_range == 0) ||
        resets_done < 2 || cover_back_to_back < 100 || cover_up_fell_in_cell == 0 ||
        cover_gaps_in_cell == 0 || cover_fanout_narrowed == 0 || cover_fanout_emptied == 0) begin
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
