// 48-bit event counters, kept as accumulators in flops and a counter RAM
//
// Every counter has a small accumulator, and a walk flushes one RAM word (the
// eight counters of one port and class, or the error counters of one port)
// per cycle through a read-modify-write pipeline. A low-word read from APB
// takes a pipeline slot of its own, flushes its word out of turn and returns
// the updated count, so a read never misses or repeats an event. The
// accumulators are sized for the longest gap between two flushes of a word.
module mcq_csr_counters
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registered events of every port
    input ingress_events_t   [NUM_PORTS-1:0] ingress,
    input admission_events_t [NUM_PORTS-1:0] admission,
    input buffer_events_t    [NUM_PORTS-1:0] buffer,
    input oq_events_t        [NUM_PORTS-1:0] oq,
    input egress_events_t    [NUM_PORTS-1:0] egress,

    // Request from the APB front end
    input  logic                  req_valid,
    input  logic                  req_write,
    input  logic [APB_ADDR_W-1:2] req_addr,
    output logic                  rsp_valid,
    output logic [APB_DATA_W-1:0] rsp_rdata,
    output logic                  rsp_error
);

  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned HIGH_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned KINDS = 8;
  localparam int unsigned KIND_W = $clog2(KINDS);
  localparam int unsigned GROUPS = NUM_CLASSES + 1;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned PORT_GROUP = NUM_CLASSES;
  localparam int unsigned WORDS = GROUPS * NUM_PORTS;
  localparam int unsigned WORD_W = $clog2(WORDS);

  // One APB transfer is outstanding at a time and a low-word read lasts six
  // cycles, so APB flushes are more than APB_GAP cycles apart (the checker
  // asserts it). Between two walk flushes of one word there are then at most
  // WORDS + WORDS / 2 cycles, and an accumulator must hold that many cycles of
  // events.
  localparam int unsigned APB_GAP = 2;
  localparam int unsigned FLUSH_INTERVAL_MAX = WORDS + (WORDS + 1) / 2;
  localparam int unsigned ECC_EVENTS_MAX = 3;
  localparam int unsigned ACC_W = $clog2(FLUSH_INTERVAL_MAX + 1);
  localparam int unsigned ECC_ACC_W = $clog2(ECC_EVENTS_MAX * FLUSH_INTERVAL_MAX + 1);
  // A flush counter takes a whole input buffer count and two single cells in a
  // cycle. Only its accumulators are this wide, and the upper bits of the
  // others are constant zero.
  localparam int unsigned FLUSH_EVENTS_MAX = (1 << FLUSH_COUNT_W) + 1;
  localparam int unsigned FLUSH_ACC_W = $clog2(FLUSH_EVENTS_MAX * FLUSH_INTERVAL_MAX + 1);
  localparam int unsigned VALUE_W = (FLUSH_ACC_W > ECC_ACC_W) ? FLUSH_ACC_W : ECC_ACC_W;

  // Address map
  localparam int unsigned ADDR_PORT_W = 5;
  localparam int unsigned CLASS_SPACE_PORT_LSB = 9;
  localparam int unsigned PORT_SPACE_PORT_LSB = 6;
  localparam logic [1:0] REGISTER_SPACE = 2'b00;
  localparam logic [1:0] CLASS_COUNTER_SPACE = 2'b01;
  localparam logic [1:0] PORT_COUNTER_SPACE = 2'b10;

  typedef logic [KINDS-1:0][COUNTER_W-1:0] word_t;
  typedef logic [KINDS-1:0][VALUE_W-1:0] acc_group_t;
  typedef logic [WORD_W-1:0] word_index_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [KIND_W-1:0] kind_t;

  typedef enum logic [1:0] {
    OLD_FROM_RAM,
    OLD_FROM_SUM,
    OLD_FROM_HELD,
    OLD_ZERO
  } old_source_e;

  function automatic word_index_t word_index(group_t group, port_t port_number);
    return WORD_W'(32'(group) * NUM_PORTS + 32'(port_number));
  endfunction

  // APB decode
  logic                          request;
  logic                          class_space;
  logic                          port_space;
  logic        [ADDR_PORT_W-1:0] addr_port_field;
  logic                          addr_mapped;
  logic                          addr_high;
  port_t                         addr_port;
  group_t                        addr_group;
  kind_t                         addr_kind;
  logic                          quick_response;
  logic                          low_read;

  // Slot choice
  logic                          apb_take;
  port_t                         walk_port;
  group_t                        walk_group;

  // Flush stage
  logic                          flush_valid;
  logic                          flush_apb;
  port_t                         flush_port;
  group_t                        flush_group;
  word_index_t                   flush_index;
  kind_t                         flush_kind;
  logic        [      WORDS-1:0] word_ready;
  logic                          flush_ready;
  logic                          flush_hits_add;
  logic                          flush_hits_write;
  acc_group_t  [  NUM_PORTS-1:0] port_value;

  // Add stage
  logic                          add_valid;
  logic                          add_apb;
  word_index_t                   add_index;
  kind_t                         add_kind;
  old_source_e                   add_source;
  word_t                         add_held;
  acc_group_t                    add_acc;
  word_t                         ram_data;
  word_t                         old_value;
  word_t                         new_value;

  // Write stage
  logic                          write_valid;
  logic                          write_apb;
  word_index_t                   write_index;
  kind_t                         write_kind;
  word_t                         write_value;
  logic        [     HIGH_W-1:0] high_hold;

  // Decode
  assign request = req_valid && (req_addr[15:14] != REGISTER_SPACE);
  assign class_space = (req_addr[15:14] == CLASS_COUNTER_SPACE);
  assign port_space = (req_addr[15:14] == PORT_COUNTER_SPACE) && (req_addr[13:11] == '0);
  assign addr_port_field = class_space ? req_addr[CLASS_SPACE_PORT_LSB+:ADDR_PORT_W] :
      req_addr[PORT_SPACE_PORT_LSB+:ADDR_PORT_W];
  assign addr_mapped = (class_space || port_space) && (32'(addr_port_field) < NUM_PORTS);
  assign addr_port = port_t'(addr_port_field);
  assign addr_group = class_space ? GROUP_W'(req_addr[8:6]) : GROUP_W'(PORT_GROUP);
  assign addr_kind = req_addr[5:3];
  assign addr_high = req_addr[2];

  assign quick_response = request && (!addr_mapped || req_write || addr_high);
  assign low_read = request && addr_mapped && !req_write && !addr_high;

  // Slot choice. A low-word read takes the slot at once and the walk waits.
  assign apb_take = low_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_port  <= '0;
      walk_group <= '0;
    end else if (!apb_take) begin
      if (32'(walk_port) == NUM_PORTS - 1) begin
        walk_port  <= '0;
        walk_group <= (32'(walk_group) == GROUPS - 1) ? '0 : walk_group + 1'b1;
      end else begin
        walk_port <= walk_port + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_valid <= 1'b0;
      flush_apb   <= 1'b0;
      flush_port  <= '0;
      flush_group <= '0;
      flush_index <= '0;
      flush_kind  <= '0;
    end else begin
      flush_valid <= 1'b1;
      flush_apb   <= apb_take;
      flush_kind  <= addr_kind;
      if (apb_take) begin
        flush_port  <= addr_port;
        flush_group <= addr_group;
        flush_index <= word_index(addr_group, addr_port);
      end else begin
        flush_port  <= walk_port;
        flush_group <= walk_group;
        flush_index <= word_index(walk_group, walk_port);
      end
    end
  end

  // Accumulators
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    mcq_csr_acc #(
        .KINDS      (KINDS),
        .GROUP_W    (GROUP_W),
        .ACC_W      (ACC_W),
        .ECC_ACC_W  (ECC_ACC_W),
        .FLUSH_ACC_W(FLUSH_ACC_W),
        .VALUE_W    (VALUE_W)
    ) u_acc (
        .clk        (clk),
        .rst_n      (rst_n),
        .ingress    (ingress[p]),
        .admission  (admission[p]),
        .buffer     (buffer[p]),
        .oq         (oq[p]),
        .egress     (egress[p]),
        .flush      (flush_valid && flush_port == port_t'(p)),
        .flush_group(flush_group),
        .flush_value(port_value[p])
    );
  end

  // Flush stage. A word still in the add or write stage is forwarded, because
  // its RAM copy is stale, and a word never written since reset reads as zero.
  assign flush_ready = word_ready[flush_index];
  assign flush_hits_add = add_valid && (add_index == flush_index);
  assign flush_hits_write = write_valid && (write_index == flush_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_ready <= '0;
      add_valid  <= 1'b0;
      add_apb    <= 1'b0;
      add_index  <= '0;
      add_kind   <= '0;
      add_source <= OLD_ZERO;
    end else begin
      add_valid <= flush_valid;
      add_apb   <= flush_valid && flush_apb;
      add_index <= flush_index;
      add_kind  <= flush_kind;
      if (flush_hits_add) begin
        add_source <= OLD_FROM_SUM;
      end else if (flush_hits_write) begin
        add_source <= OLD_FROM_HELD;
      end else if (!flush_ready) begin
        add_source <= OLD_ZERO;
      end else begin
        add_source <= OLD_FROM_RAM;
      end
      if (flush_valid) begin
        word_ready[flush_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    add_held <= write_value;
    add_acc  <= port_value[flush_port];
  end

  // Counter RAM
  mcq_ram_1r1w #(
      .WIDTH($bits(word_t)),
      .DEPTH(WORDS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_index),
      .wr_data(write_value),
      .rd_en  (flush_valid && flush_ready && !flush_hits_add && !flush_hits_write),
      .rd_addr(flush_index),
      .rd_data(ram_data)
  );

  // Add stage
  always_comb begin
    case (add_source)
      OLD_FROM_RAM:  old_value = ram_data;
      OLD_FROM_SUM:  old_value = write_value;
      OLD_FROM_HELD: old_value = add_held;
      default:       old_value = '0;
    endcase
    for (int k = 0; k < KINDS; k++) begin
      new_value[k] = old_value[k] + COUNTER_W'(add_acc[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_apb   <= 1'b0;
      write_index <= '0;
      write_kind  <= '0;
    end else begin
      write_valid <= add_valid;
      write_apb   <= add_apb;
      write_index <= add_index;
      write_kind  <= add_kind;
    end
  end

  always_ff @(posedge clk) begin
    write_value <= new_value;
  end

  // High word of the last low-word read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_hold <= '0;
    end else if (write_valid && write_apb) begin
      high_hold <= write_value[write_kind][COUNTER_W-1:APB_DATA_W];
    end
  end

  // Response
  assign rsp_valid = quick_response || (write_valid && write_apb);
  assign rsp_error = quick_response && !addr_mapped;

  always_comb begin
    if (quick_response) begin
      rsp_rdata = (addr_mapped && !req_write && addr_high) ? APB_DATA_W'(high_hold) : '0;
    end else begin
      rsp_rdata = write_value[write_kind][APB_DATA_W-1:0];
    end
  end

endmodule
