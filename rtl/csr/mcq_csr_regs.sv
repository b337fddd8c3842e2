// Configuration registers, interrupt state and their read path
//
// A request is decoded in the cycle it arrives and answered in the same
// cycle, and a write lands on the edge that completes its APB transfer. The
// configuration flops drive the units directly. A partial write merges the
// strobed bytes of pwdata into the current value of the register, so a field
// that spans two bytes can be written a byte at a time.
module mcq_csr_regs
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request from the APB front end
    input  logic                  req_valid,
    input  logic                  req_commit,
    input  logic                  req_write,
    input  logic [APB_ADDR_W-1:2] req_addr,
    input  logic [APB_DATA_W-1:0] req_wdata,
    input  logic [           3:0] req_strb,
    output logic                  rsp_valid,
    output logic [APB_DATA_W-1:0] rsp_rdata,
    output logic                  rsp_error,

    // Interrupt causes, any port
    input logic protocol_error,
    input logic tx_credit_error,
    input logic ecc_uncorrectable,
    input logic ecc_corrected,

    input port_mask_t port_up,
    input port_mask_t port_down,

    // Error logs
    input  logic       [ECC_LOGS-1:0] ecc_log_valid,
    input  logic       [ECC_LOGS-1:0] ecc_log_overflow,
    input  port_t      [ECC_LOGS-1:0] ecc_log_port,
    input  ecc_where_t [ECC_LOGS-1:0] ecc_log_location,
    output logic       [ECC_LOGS-1:0] ecc_log_clear,

    output global_cfg_t                   glb,
    output class_cfg_t  [NUM_CLASSES-1:0] cls,
    output port_cfg_t   [  NUM_PORTS-1:0] port,
    output logic                          irq
);

  // Address map
  localparam logic [7:0] GLOBAL_PAGE = 8'h00;
  localparam logic [7:0] CLASS_PAGE = 8'h01;
  localparam logic [5:0] PORT_PAGES = 6'h02;
  localparam int unsigned ADDR_PORT_W = 5;

  localparam logic [7:0] OFFSET_ID = 8'h00;
  localparam logic [7:0] OFFSET_PARAMS = 8'h04;
  localparam logic [7:0] OFFSET_CLASS_ENABLE = 8'h08;
  localparam logic [7:0] OFFSET_SCHED_CTRL = 8'h0C;
  localparam logic [7:0] OFFSET_PORT_UP_MIN = 8'h10;
  localparam logic [7:0] OFFSET_CONFIG_STATUS = 8'h14;
  localparam logic [7:0] OFFSET_IRQ_STATUS = 8'h20;
  localparam logic [7:0] OFFSET_IRQ_ENABLE = 8'h24;
  localparam logic [1:0] ECC_LOG_PAGE = 2'b01;

  localparam logic [4:0] OFFSET_CLASS_CTRL = 5'h00;
  localparam logic [4:0] OFFSET_QUANTUM = 5'h04;
  localparam logic [4:0] OFFSET_ADMIT = 5'h08;
  localparam logic [4:0] OFFSET_LL_CREDITS = 5'h0C;
  localparam logic [4:0] OFFSET_OQ_LIMIT = 5'h10;
  localparam logic [4:0] OFFSET_TX_CREDITS = 5'h14;

  localparam logic [4:0] OFFSET_PORT_CTRL = 5'h00;
  localparam logic [4:0] OFFSET_RATE_INC = 5'h04;
  localparam logic [4:0] OFFSET_CLASS_MAP = 5'h08;
  localparam logic [4:0] OFFSET_PORT_STATUS = 5'h0C;

  // Interrupt causes
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned IRQ_PROTOCOL_ERROR = 0;
  localparam int unsigned IRQ_TX_CREDIT_ERROR = 1;
  localparam int unsigned IRQ_CONFIG_ERROR = 2;
  localparam int unsigned IRQ_ECC_UNCORRECTABLE = 3;
  localparam int unsigned IRQ_ECC_CORRECTED = 4;

  // Reset values
  localparam int unsigned PORT_UP_MIN_RESET = PRESET_LOW_CYCLES;
  localparam int unsigned MCAST_WEIGHT_RESET = 1;
  localparam int unsigned QUANTUM_RESET = 1;
  localparam int unsigned BETA_EXP_RESET = 1;
  localparam int unsigned LL_CREDITS_RESET = 64;
  localparam int unsigned OQ_LIMIT_RESET = 256;
  localparam int unsigned TX_CREDITS_RESET = 128;

  // Lossless reserves above this leave no shared pool
  localparam int unsigned RESERVE_LIMIT = IB_CELLS - IB_SPARE;
  localparam int unsigned RESERVE_SUM_W = IB_COUNT_W + $clog2(NUM_CLASSES);

  // Register layouts
  typedef struct packed {
    logic [15:0] ib_cells;
    logic [7:0]  num_classes;
    logic [7:0]  num_ports;
  } params_reg_t;

  typedef struct packed {
    logic [15:0]         reserved_31_16;
    logic [WEIGHT_W-1:0] mcast_weight;
    logic                reserved_7;
    logic [ITER_W-1:0]   iter_budget;
    logic [2:0]          reserved_3_1;
    logic                starter;
  } sched_ctrl_reg_t;

  typedef struct packed {
    logic [24:0] reserved_31_7;
    level_t      level;
    logic [1:0]  reserved_3_2;
    logic        strict;
    logic        lossless;
  } class_ctrl_reg_t;

  typedef struct packed {
    logic [23:0]             reserved_31_8;
    logic signed [EXP_W-1:0] beta_exp;
    logic signed [EXP_W-1:0] alpha_exp;
  } admit_reg_t;

  typedef struct packed {
    logic [28:0] reserved_31_3;
    logic        disabled;
    logic        enabled;
    logic        port_up;
  } port_status_reg_t;

  typedef struct packed {
    logic [18:0] reserved_31_13;
    logic [4:0]  port;
    logic [5:0]  reserved_7_2;
    logic        overflow;
    logic        valid;
  } ecc_log_status_reg_t;

  typedef struct packed {
    logic [ECC_SYNDROME_W-1:0] syndrome;
    logic [4:0]                reserved_23_19;
    logic [ECC_LANE_W-1:0]     lane;
    logic [1:0]                reserved_15_14;
    logic [BEAT_W-1:0]         beat;
    logic [1:0]                reserved_11_10;
    logic [ECC_ADDR_W-1:0]     address;
  } ecc_log_location_reg_t;

  function automatic logic [NUM_CLASSES-1:0][CLASS_W-1:0] identity_class_map();
    for (int h = 0; h < NUM_CLASSES; h++) begin
      identity_class_map[h] = class_t'(h);
    end
  endfunction

  localparam global_cfg_t GLOBAL_RESET = '{
      class_enable: '1,
      starter_qps: 1'b0,
      iter_budget: ITER_W'(ITER_MAX),
      mcast_weight: WEIGHT_W'(MCAST_WEIGHT_RESET),
      port_up_min: UP_MIN_W'(PORT_UP_MIN_RESET)
  };

  localparam class_cfg_t CLASS_RESET = '{
      lossless: 1'b0,
      strict: 1'b0,
      level: '0,
      quantum: QUANTUM_W'(QUANTUM_RESET),
      alpha_exp: '0,
      beta_exp: EXP_W'(BETA_EXP_RESET),
      ll_credits: IB_COUNT_W'(LL_CREDITS_RESET),
      oq_limit: OQ_COUNT_W'(OQ_LIMIT_RESET),
      tx_credits: TX_CREDIT_W'(TX_CREDITS_RESET)
  };

  localparam port_cfg_t PORT_RESET = '{
      enable: 1'b0,
      rate_inc: RATE_FULL,
      class_map: identity_class_map()
  };

  logic            [   APB_ADDR_W-1:0] addr;
  logic                                global_hit;
  logic                                class_hit;
  logic                                port_hit;
  logic            [              7:0] global_offset;
  logic            [              4:0] block_offset;
  class_t                              class_index;
  logic            [  ADDR_PORT_W-1:0] port_field;
  port_t                               port_index;
  logic                                port_exists;
  logic                                write_now;
  logic                                ecc_log_hit;
  logic            [              2:0] ecc_log_index;
  logic                                ecc_log_second;
  ecc_where_t                          read_location;

  global_cfg_t                         glb_q;
  logic            [        IRQ_W-1:0] irq_status;
  logic            [        IRQ_W-1:0] irq_enable;
  logic            [        IRQ_W-1:0] irq_set;
  logic            [        IRQ_W-1:0] irq_clear;
  logic                                overcommit_q;
  logic                                overcommit;
  logic            [RESERVE_SUM_W-1:0] reserve_sum;

  class_cfg_t                          read_class;
  port_cfg_t                           read_port;
  logic            [   APB_DATA_W-1:0] read_data;
  logic                                read_mapped;
  logic            [   APB_DATA_W-1:0] strobe_mask;
  logic            [   APB_DATA_W-1:0] merged;
  sched_ctrl_reg_t                     sched_write;
  class_ctrl_reg_t                     class_ctrl_write;
  admit_reg_t                          admit_write;
  logic                                unused_reserved;

  // Decode
  assign addr = {req_addr, 2'b00};
  assign global_hit = (addr[15:8] == GLOBAL_PAGE);
  assign class_hit = (addr[15:8] == CLASS_PAGE);
  assign port_hit = (addr[15:10] == PORT_PAGES);
  assign global_offset = addr[7:0];
  assign block_offset = addr[4:0];
  assign class_index = addr[7:5];
  assign port_field = addr[9:5];
  assign port_index = port_t'(port_field);
  assign port_exists = (32'(port_field) < NUM_PORTS);
  assign write_now = req_commit && req_write;
  assign ecc_log_index = global_offset[5:3];
  assign ecc_log_second = global_offset[2];
  assign ecc_log_hit = global_hit && (global_offset[7:6] == ECC_LOG_PAGE) &&
      (32'(ecc_log_index) < ECC_LOGS);
  assign read_location = ecc_log_location[ecc_log_index];

  assign read_class = cls[class_index];
  assign read_port = port[port_index];

  // Read path
  always_comb begin
    read_data   = '0;
    read_mapped = 1'b0;
    if (global_hit) begin
      read_mapped = 1'b1;
      case (global_offset)
        OFFSET_ID: begin
          read_data = MCQ_ID;
        end
        OFFSET_PARAMS: begin
          read_data = params_reg_t'{
              ib_cells: 16'(IB_CELLS),
              num_classes: 8'(NUM_CLASSES),
              num_ports: 8'(NUM_PORTS)
          };
        end
        OFFSET_CLASS_ENABLE: begin
          read_data = APB_DATA_W'(glb_q.class_enable);
        end
        OFFSET_SCHED_CTRL: begin
          read_data = sched_ctrl_reg_t'{
              mcast_weight: glb_q.mcast_weight,
              iter_budget: glb_q.iter_budget,
              starter: glb_q.starter_qps,
              default: '0
          };
        end
        OFFSET_PORT_UP_MIN: begin
          read_data = APB_DATA_W'(glb_q.port_up_min);
        end
        OFFSET_CONFIG_STATUS: begin
          read_data = APB_DATA_W'(overcommit_q);
        end
        OFFSET_IRQ_STATUS: begin
          read_data = APB_DATA_W'(irq_status);
        end
        OFFSET_IRQ_ENABLE: begin
          read_data = APB_DATA_W'(irq_enable);
        end
        default: begin
          read_mapped = ecc_log_hit;
          if (ecc_log_hit && ecc_log_second) begin
            read_data = ecc_log_location_reg_t'{
                syndrome: read_location.syndrome,
                lane: read_location.lane,
                beat: read_location.beat,
                address: read_location.address,
                default: '0
            };
          end else if (ecc_log_hit) begin
            read_data = ecc_log_status_reg_t'{
                port: 5'(ecc_log_port[ecc_log_index]),
                overflow: ecc_log_overflow[ecc_log_index],
                valid: ecc_log_valid[ecc_log_index],
                default: '0
            };
          end
        end
      endcase
    end else if (class_hit) begin
      read_mapped = 1'b1;
      case (block_offset)
        OFFSET_CLASS_CTRL: begin
          read_data = class_ctrl_reg_t'{
              level: read_class.level,
              strict: read_class.strict,
              lossless: read_class.lossless,
              default: '0
          };
        end
        OFFSET_QUANTUM: begin
          read_data = APB_DATA_W'(read_class.quantum);
        end
        OFFSET_ADMIT: begin
          read_data = admit_reg_t'{
              beta_exp: read_class.beta_exp,
              alpha_exp: read_class.alpha_exp,
              default: '0
          };
        end
        OFFSET_LL_CREDITS: begin
          read_data = APB_DATA_W'(read_class.ll_credits);
        end
        OFFSET_OQ_LIMIT: begin
          read_data = APB_DATA_W'(read_class.oq_limit);
        end
        OFFSET_TX_CREDITS: begin
          read_data = APB_DATA_W'(read_class.tx_credits);
        end
        default: begin
          read_mapped = 1'b0;
        end
      endcase
    end else if (port_hit && port_exists) begin
      read_mapped = 1'b1;
      case (block_offset)
        OFFSET_PORT_CTRL: begin
          read_data = APB_DATA_W'(read_port.enable);
        end
        OFFSET_RATE_INC: begin
          read_data = APB_DATA_W'(read_port.rate_inc);
        end
        OFFSET_CLASS_MAP: begin
          read_data = APB_DATA_W'(read_port.class_map);
        end
        OFFSET_PORT_STATUS: begin
          read_data = port_status_reg_t'{
              disabled: port_down[port_index],
              enabled: read_port.enable,
              port_up: port_up[port_index],
              default: '0
          };
        end
        default: begin
          read_mapped = 1'b0;
        end
      endcase
    end
  end

  // The counter block answers everything outside the register pages
  assign rsp_valid = req_valid && (addr[15:14] == 2'b00);
  assign rsp_rdata = read_data;
  assign rsp_error = !read_mapped;

  // Byte merge of a write
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      strobe_mask[8*b+:8] = {8{req_strb[b]}};
    end
  end

  assign merged = (req_wdata & strobe_mask) | (read_data & ~strobe_mask);
  assign sched_write = sched_ctrl_reg_t'(merged);
  assign class_ctrl_write = class_ctrl_reg_t'(merged);
  assign admit_write = admit_reg_t'(merged);

  // Reserved bits of a write are dropped
  assign unused_reserved = |{
      sched_write.reserved_31_16,
      sched_write.reserved_7,
      sched_write.reserved_3_1,
      class_ctrl_write.reserved_31_7,
      class_ctrl_write.reserved_3_2,
      admit_write.reserved_31_8
  };

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb_q      <= GLOBAL_RESET;
      irq_enable <= '0;
    end else if (write_now && global_hit) begin
      case (global_offset)
        OFFSET_CLASS_ENABLE: begin
          glb_q.class_enable <= merged[NUM_CLASSES-1:0];
        end
        OFFSET_SCHED_CTRL: begin
          glb_q.starter_qps  <= sched_write.starter;
          glb_q.iter_budget  <= sched_write.iter_budget;
          glb_q.mcast_weight <= sched_write.mcast_weight;
        end
        OFFSET_PORT_UP_MIN: begin
          glb_q.port_up_min <= merged[UP_MIN_W-1:0];
        end
        OFFSET_IRQ_ENABLE: begin
          irq_enable <= merged[IRQ_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  assign glb = glb_q;

  // Class registers
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    class_cfg_t class_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        class_q <= CLASS_RESET;
      end else if (write_now && class_hit && class_index == class_t'(c)) begin
        case (block_offset)
          OFFSET_CLASS_CTRL: begin
            class_q.lossless <= class_ctrl_write.lossless;
            class_q.strict   <= class_ctrl_write.strict;
            class_q.level    <= class_ctrl_write.level;
          end
          OFFSET_QUANTUM: begin
            class_q.quantum <= merged[QUANTUM_W-1:0];
          end
          OFFSET_ADMIT: begin
            class_q.alpha_exp <= admit_write.alpha_exp;
            class_q.beta_exp  <= admit_write.beta_exp;
          end
          OFFSET_LL_CREDITS: begin
            class_q.ll_credits <= merged[IB_COUNT_W-1:0];
          end
          OFFSET_OQ_LIMIT: begin
            class_q.oq_limit <= merged[OQ_COUNT_W-1:0];
          end
          OFFSET_TX_CREDITS: begin
            class_q.tx_credits <= merged[TX_CREDIT_W-1:0];
          end
          default: begin
          end
        endcase
      end
    end

    assign cls[c] = class_q;
  end

  // Port registers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    port_cfg_t port_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_q <= PORT_RESET;
      end else if (write_now && port_hit && port_exists && port_index == port_t'(p)) begin
        case (block_offset)
          OFFSET_PORT_CTRL: begin
            port_q.enable <= merged[0];
          end
          OFFSET_RATE_INC: begin
            port_q.rate_inc <= merged[RATE_W-1:0];
          end
          OFFSET_CLASS_MAP: begin
            port_q.class_map <= merged[NUM_CLASSES*CLASS_W-1:0];
          end
          default: begin
          end
        endcase
      end
    end

    assign port[p] = port_q;
  end

  // Lossless reserve check
  always_comb begin
    reserve_sum = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (glb_q.class_enable[c] && cls[c].lossless) begin
        reserve_sum = reserve_sum + RESERVE_SUM_W'(cls[c].ll_credits);
      end
    end
  end

  assign overcommit = (32'(reserve_sum) > RESERVE_LIMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overcommit_q <= 1'b0;
    end else begin
      overcommit_q <= overcommit;
    end
  end

  // Interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_PROTOCOL_ERROR] = protocol_error;
    irq_set[IRQ_TX_CREDIT_ERROR] = tx_credit_error;
    irq_set[IRQ_CONFIG_ERROR] = overcommit && !overcommit_q;
    irq_set[IRQ_ECC_UNCORRECTABLE] = ecc_uncorrectable;
    irq_set[IRQ_ECC_CORRECTED] = ecc_corrected;
  end

  assign irq_clear = (write_now && global_hit && global_offset == OFFSET_IRQ_STATUS) ?
      (req_wdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;

  // Error log clear, write 1 to VALID
  for (genvar n = 0; n < ECC_LOGS; n++) begin : g_ecc_log_clear
    assign ecc_log_clear[n] = write_now && ecc_log_hit && !ecc_log_second &&
        (ecc_log_index == 3'(n)) && req_strb[0] && req_wdata[0];
  end

  // A cause that fires in the cycle it is cleared stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq        <= |(irq_status & irq_enable);
    end
  end

endmodule
