// Moselle-CIOQ shared parameters, header layout, descriptors and configuration types

`ifndef MCQ_NUM_PORTS
`define MCQ_NUM_PORTS 32
`endif

// Smaller buffers and beats for the formal proofs only
`ifndef MCQ_IB_CELLS
`define MCQ_IB_CELLS 1024
`endif
`ifndef MCQ_DATA_W
`define MCQ_DATA_W 512
`endif
`ifndef MCQ_OQ_CELLS
`define MCQ_OQ_CELLS 256
`endif

package mcq_pkg;

  // Architecture parameters
  localparam int unsigned NUM_PORTS = `MCQ_NUM_PORTS;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned DATA_W = `MCQ_DATA_W;
  localparam int unsigned BEATS = 4;
  localparam int unsigned IB_CELLS = `MCQ_IB_CELLS;
  localparam int unsigned OQ_CELLS = `MCQ_OQ_CELLS;
  localparam int unsigned ITER_MAX = 4;

  // Derived widths
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned IB_ADDR_W = $clog2(IB_CELLS);
  localparam int unsigned IB_COUNT_W = IB_ADDR_W + 1;
  localparam int unsigned OQ_ADDR_W = $clog2(OQ_CELLS);
  localparam int unsigned OQ_COUNT_W = OQ_ADDR_W + 1;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned ITER_W = 3;

  // Queues at one input: unicast VOQ (dest, class) is dest * NUM_CLASSES + class,
  // multicast queue of class c is NUM_VOQ + c.
  localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned NUM_MCQ = NUM_CLASSES;
  localparam int unsigned NUM_QUEUES = NUM_VOQ + NUM_MCQ;
  localparam int unsigned VOQ_W = $clog2(NUM_VOQ);
  localparam int unsigned QUEUE_W = $clog2(NUM_QUEUES);

  // SECDED codes: (72,64) per data lane, (15,10) per cell pointer
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANE_CODE_W = 72;
  localparam int unsigned LANES = DATA_W / LANE_W;
  localparam int unsigned BEAT_CODE_W = LANES * LANE_CODE_W;
  localparam int unsigned PTR_CODE_W = 15;

  // Scheduler
  localparam int unsigned SCHED_COUNT_W = 4;
  localparam int unsigned SCHED_COUNT_MAX = (1 << SCHED_COUNT_W) - 1;
  localparam int unsigned MAX_INFLIGHT = 8;
  localparam int unsigned INFLIGHT_W = $clog2(MAX_INFLIGHT);

  // Slot timing. The slot phase counts 0..3 from the end of core reset.
  // A snapshot is taken on every even phase. Plane A matchings issue on
  // ISSUE_PHASE_A and plane B matchings on ISSUE_PHASE_B. The input buffer
  // reads bank b of a matching issued at cycle t at t + IB_BANK_DELAY + b and
  // presents beat b on its read-out at t + IB_RD_LAT + b. The crossbar adds
  // XBAR_LAT registered cycles.
  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] ISSUE_PHASE_A = 2'd2;
  localparam logic [PHASE_W-1:0] ISSUE_PHASE_B = 2'd0;
  localparam int unsigned IB_BANK_DELAY = 2;
  localparam int unsigned IB_RD_LAT = 4;
  localparam int unsigned XBAR_LAT = 1;
  localparam int unsigned ISSUE_TO_OQ = IB_RD_LAT + XBAR_LAT;

  // Port disable. After port_up falls, a port change reaches the snapshots
  // within PORT_MASK_LAT cycles, a snapshot issues within MATCH_LATENCY_MAX
  // cycles, and its last beat lands in the output queue ISSUE_TO_OQ + BEATS
  // cycles later. The flush starts after that, with two cycles of margin.
  localparam int unsigned PORT_MASK_LAT = 2;
  localparam int unsigned MATCH_LATENCY_MAX = 16;
  localparam int unsigned FLUSH_DRAIN_CYCLES = PORT_MASK_LAT + MATCH_LATENCY_MAX + ISSUE_TO_OQ +
      BEATS + 2;

  // Output-queue headroom: matchings in flight plus the back-pressure mask
  // pipeline, each of which can still add one cell to an output.
  localparam int unsigned OQ_HEADROOM = 12;

  // Input buffer addresses held outside the lossless reserves and the shared
  // pool, so that lost free-list addresses never take a credited buffer.
  localparam int unsigned IB_SPARE = 8;

  // Cell header: the low 128 bits of beat 0
  localparam int unsigned HDR_W = 128;
  localparam int unsigned HDR_TYPE_BIT = 0;
  localparam int unsigned HDR_CLASS_LSB = 1;
  localparam int unsigned HDR_DEST_LSB = 4;
  localparam int unsigned HDR_DEST_W = 5;
  localparam int unsigned HDR_FANOUT_LSB = 16;
  localparam int unsigned HDR_FANOUT_W = 32;
  localparam int unsigned HDR_CRC_LSB = 112;
  localparam int unsigned HDR_CRC_W = 16;
  localparam int unsigned HDR_CRC_MSG_W = HDR_CRC_LSB;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // Both reset inputs pass a synchronizer of this many stages, and then this
  // many registers beside each unit
  localparam int unsigned RESET_SYNC_STAGES = 2;
  localparam int unsigned RESET_DIST_STAGES = 1;

  // Registers
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [31:0] MCQ_ID = 32'h4D43_5131;
  localparam int unsigned RATE_W = 17;
  localparam logic [RATE_W-1:0] RATE_FULL = 17'h1_0000;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned TX_CREDIT_W = 16;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned UP_MIN_W = 16;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [IB_ADDR_W-1:0] ib_addr_t;
  typedef logic [OQ_ADDR_W-1:0] oq_addr_t;
  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [SCHED_COUNT_W-1:0] sched_count_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;
  typedef logic [NUM_CLASSES-1:0] class_mask_t;

  typedef enum logic [1:0] {
    CELL_UNICAST   = 2'd0,
    CELL_MULTICAST = 2'd1
  } cell_type_e;

  typedef enum logic [3:0] {
    DROP_NONE       = 4'd0,
    DROP_CRC        = 4'd1,
    DROP_FRAMING    = 4'd2,
    DROP_CLASS      = 4'd3,
    DROP_NO_DEST    = 4'd4,
    DROP_CONGESTION = 4'd5,
    DROP_PROTOCOL   = 4'd6,
    DROP_QUARANTINE = 4'd7,
    DROP_DISABLED   = 4'd8,
    DROP_FLUSH      = 4'd9,
    DROP_POISON     = 4'd10
  } drop_reason_e;

  // Header fields of a cell that passed the port checks, valid with its first beat
  typedef struct packed {
    logic       mcast;
    port_t      dest;
    port_mask_t fanout;
    class_t     tclass;
    class_t     vc;
    logic       lossless;
  } cell_info_t;

  // One beat on a read-out or a crossbar plane
  typedef struct packed {
    logic              valid;
    logic              sop;
    logic              eop;
    class_t            tclass;
    logic              mcast;
    logic              poison;
    logic [DATA_W-1:0] data;
  } xbar_beat_t;

  // Issued matching, seen from one output and from one input
  typedef struct packed {
    logic   valid;
    port_t  src;
    class_t tclass;
    logic   mcast;
  } issue_out_t;

  typedef struct packed {
    logic   valid;
    port_t  dest;
    class_t tclass;
    logic   mcast;
  } issue_in_t;

  // Configuration
  typedef struct packed {
    class_mask_t         class_enable;
    logic                starter_qps;
    logic [ITER_W-1:0]   iter_budget;
    logic [WEIGHT_W-1:0] mcast_weight;
    logic [UP_MIN_W-1:0] port_up_min;
  } global_cfg_t;

  typedef struct packed {
    logic                   lossless;
    logic                   strict;
    level_t                 level;
    logic [QUANTUM_W-1:0]   quantum;
    logic signed [EXP_W-1:0] alpha_exp;
    logic signed [EXP_W-1:0] beta_exp;
    logic [IB_COUNT_W-1:0]  ll_credits;
    logic [OQ_COUNT_W-1:0]  oq_limit;
    logic [TX_CREDIT_W-1:0] tx_credits;
  } class_cfg_t;

  typedef struct packed {
    logic                             enable;
    logic [RATE_W-1:0]                rate_inc;
    logic [NUM_CLASSES-1:0][CLASS_W-1:0] class_map;
  } port_cfg_t;

  // Counted events, one struct per source unit and port
  typedef struct packed {
    logic   crc_err;
    logic   framing_err;
    logic   class_err;
    logic   disabled_drop;
    logic   nodest_drop;
    class_t nodest_class;
  } ingress_events_t;

  typedef struct packed {
    logic   rx_cell;
    class_t rx_class;
    logic   congestion_drop;
    logic   protocol_err;
    logic   quarantine_drop;
    class_t drop_class;
  } admission_events_t;

  // Where a memory error was found, valid with its error bits. For cell data
  // the address is the cell, with the beat and the first failing 64-bit lane
  // (an uncorrectable lane first). For pointers the address is the word of the
  // pointer RAM, beat names the RAM (ECC_RAM_*) and lane is zero. The syndrome
  // is the overall parity above the Hamming syndrome.
  localparam int unsigned ECC_ADDR_W = IB_ADDR_W;
  localparam int unsigned ECC_LANE_W = $clog2(LANES);
  localparam int unsigned ECC_SYNDROME_W = 8;
  localparam logic [BEAT_W-1:0] ECC_RAM_FREE_LIST = 2'd0;
  localparam logic [BEAT_W-1:0] ECC_RAM_LINK = 2'd1;

  // Error logs, two words each from ECC_LOG_BASE: first corrected and first
  // uncorrectable error of input-buffer data, input-buffer pointers and
  // output-queue data
  localparam int unsigned ECC_LOGS = 6;
  localparam int unsigned ECC_LOG_IB_DATA_CORRECTED = 0;
  localparam int unsigned ECC_LOG_IB_DATA_UNCORRECTABLE = 1;
  localparam int unsigned ECC_LOG_IB_PTR_CORRECTED = 2;
  localparam int unsigned ECC_LOG_IB_PTR_UNCORRECTABLE = 3;
  localparam int unsigned ECC_LOG_OQ_DATA_CORRECTED = 4;
  localparam int unsigned ECC_LOG_OQ_DATA_UNCORRECTABLE = 5;

  typedef struct packed {
    logic [ECC_ADDR_W-1:0]     address;
    logic [BEAT_W-1:0]         beat;
    logic [ECC_LANE_W-1:0]     lane;
    logic [ECC_SYNDROME_W-1:0] syndrome;
  } ecc_where_t;

  // A flush count of the input buffer covers up to a whole class of cells
  localparam int unsigned FLUSH_COUNT_W = IB_COUNT_W;
  typedef logic [FLUSH_COUNT_W-1:0] flush_count_t;

  typedef struct packed {
    logic         ecc_corrected;
    logic         ecc_uncorrected;
    logic         ptr_corrected;
    logic         ptr_uncorrected;
    ecc_where_t   ecc_where;
    ecc_where_t   ptr_where;
    flush_count_t flush_count;
    class_t       flush_class;
    logic         quarantine_drop;
    class_t       quarantine_class;
  } buffer_events_t;

  typedef struct packed {
    logic        poison_drop;
    class_t      poison_class;
    logic        ecc_corrected;
    logic        ecc_uncorrected;
    ecc_where_t  ecc_where;
    class_mask_t flush_drop;
  } oq_events_t;

  typedef struct packed {
    logic   tx_cell;
    class_t tx_class;
    logic   poison_drop;
    logic   credit_err;
    logic   flush_drop;
  } egress_events_t;

  // Header helpers
  function automatic logic [15:0] crc16_step(logic [15:0] crc, logic bit_in);
    logic feedback;
    feedback = crc[15] ^ bit_in;
    crc16_step = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
  endfunction

  // CRC-16 over header bits [111:0], byte 0 (bits 7:0) first, each byte MSB first
  function automatic logic [15:0] header_crc(logic [HDR_W-1:0] header);
    logic [15:0] crc;
    crc = CRC_INIT;
    for (int byte_index = 0; byte_index < HDR_CRC_MSG_W / 8; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        crc = crc16_step(crc, header[byte_index*8+bit_index]);
      end
    end
    return crc;
  endfunction

  function automatic voq_t voq_index(port_t dest, class_t tclass);
    return voq_t'({dest, tclass});
  endfunction

endpackage
