// Register map of the bench, written from the register tables of the specification
package mcq_csr_tb_pkg;
  import mcq_pkg::*;

  localparam int unsigned COUNTER_BITS = 48;
  localparam longint unsigned COUNTER_MASK = (64'd1 << COUNTER_BITS) - 1;
  localparam int unsigned IRQ_CAUSES = 5;
  localparam int unsigned RESERVE_LIMIT = 1024 - 8;

  localparam int unsigned ADDR_ID = 'h0000;
  localparam int unsigned ADDR_PARAMS = 'h0004;
  localparam int unsigned ADDR_CLASS_ENABLE = 'h0008;
  localparam int unsigned ADDR_SCHED_CTRL = 'h000C;
  localparam int unsigned ADDR_PORT_UP_MIN = 'h0010;
  localparam int unsigned ADDR_CONFIG_STATUS = 'h0014;
  localparam int unsigned ADDR_IRQ_STATUS = 'h0020;
  localparam int unsigned ADDR_IRQ_ENABLE = 'h0024;
  localparam int unsigned ADDR_ECC_LOG = 'h0040;
  localparam int unsigned ECC_LOG_COUNT = 6;
  localparam int unsigned ECC_LOG_STRIDE = 8;

  localparam int unsigned CLASS_BASE = 'h0100;
  localparam int unsigned CLASS_STRIDE = 'h20;
  localparam int unsigned PORT_BASE = 'h0800;
  localparam int unsigned PORT_STRIDE = 'h20;
  localparam int unsigned CLASS_COUNTER_BASE = 'h4000;
  localparam int unsigned PORT_COUNTER_BASE = 'h8000;
  localparam int unsigned MAP_PORTS = 32;

  typedef enum int {
    REG_UNMAPPED,
    REG_RW,
    REG_CONSTANT,
    REG_IRQ_STATUS,
    REG_CONFIG_STATUS,
    REG_PORT_STATUS,
    REG_ECC_LOG_STATUS,
    REG_ECC_LOG_LOCATION,
    REG_COUNTER_LOW,
    REG_COUNTER_HIGH
  } reg_kind_e;

  typedef struct {
    reg_kind_e   kind;
    logic [31:0] mask;
    logic [31:0] reset;
    int unsigned port_number;
    bit          class_counter;
    int unsigned class_number;
    int unsigned counter_kind;
    int unsigned log_number;
  } reg_info_t;

  // Port sequence of a disable, as the specification orders it
  typedef enum int {
    PORT_DOWN,
    PORT_UP,
    PORT_DRAIN,
    PORT_FLUSH,
    PORT_RELEASE
  } port_state_e;

  typedef struct {
    bit          valid;
    bit          overflow;
    int unsigned port_number;
    logic [31:0] location;
  } ecc_log_t;

  // Location word of an error log entry
  function automatic logic [31:0] location_word(ecc_where_t where);
    return {where.syndrome, 5'b0, where.lane, 2'b0, where.beat, 2'b0, where.address};
  endfunction

  function automatic reg_info_t rw(logic [31:0] mask, logic [31:0] reset);
    reg_info_t info;
    info = '{kind: REG_RW, mask: mask, reset: reset, default: 0};
    return info;
  endfunction

  function automatic reg_info_t decode(int unsigned addr);
    reg_info_t   info;
    int unsigned offset;
    int unsigned index;
    info   = '{kind: REG_UNMAPPED, default: 0};
    addr   = addr & 'hFFFC;
    offset = addr % 'h20;
    if (addr < 'h0100) begin
      case (addr)
        ADDR_ID: info = '{kind: REG_CONSTANT, reset: 32'h4D43_5131, default: 0};
        ADDR_PARAMS:
        info = '{kind: REG_CONSTANT, reset: {16'd1024, 8'd8, 8'(NUM_PORTS)}, default: 0};
        ADDR_CLASS_ENABLE: info = rw(32'h0000_00FF, 32'h0000_00FF);
        ADDR_SCHED_CTRL: info = rw(32'h0000_FF71, 32'h0000_0140);
        ADDR_PORT_UP_MIN: info = rw(32'h0000_FFFF, 32'd64);
        ADDR_CONFIG_STATUS: info = '{kind: REG_CONFIG_STATUS, default: 0};
        ADDR_IRQ_STATUS: info = '{kind: REG_IRQ_STATUS, mask: 32'h1F, default: 0};
        ADDR_IRQ_ENABLE: info = rw(32'h0000_001F, 32'h0);
        default: begin
          if (addr >= ADDR_ECC_LOG && addr < ADDR_ECC_LOG + ECC_LOG_COUNT * ECC_LOG_STRIDE) begin
            info = '{
                kind: (addr % 8 == 0) ? REG_ECC_LOG_STATUS : REG_ECC_LOG_LOCATION,
                log_number: (addr - ADDR_ECC_LOG) / ECC_LOG_STRIDE,
                default: 0
            };
          end
        end
      endcase
    end else if (addr < 'h0200) begin
      case (offset)
        'h00: info = rw(32'h0000_0073, 32'h0);
        'h04: info = rw(32'h0000_FFFF, 32'd1);
        'h08: info = rw(32'h0000_00FF, 32'h10);
        'h0C: info = rw(32'h0000_07FF, 32'd64);
        'h10: info = rw(32'h0000_01FF, 32'd256);
        'h14: info = rw(32'h0000_FFFF, 32'd128);
        default: ;
      endcase
    end else if (addr >= PORT_BASE && addr < PORT_BASE + MAP_PORTS * PORT_STRIDE) begin
      index = (addr - PORT_BASE) / PORT_STRIDE;
      if (index < NUM_PORTS) begin
        case (offset)
          'h00: info = rw(32'h0000_0001, 32'h0);
          'h04: info = rw(32'h0001_FFFF, 32'h0001_0000);
          'h08: info = rw(32'h00FF_FFFF, 32'h00FA_C688);
          'h0C: info = '{kind: REG_PORT_STATUS, default: 0};
          default: ;
        endcase
        info.port_number = index;
      end
    end else if (addr >= CLASS_COUNTER_BASE && addr < PORT_COUNTER_BASE) begin
      index = (addr - CLASS_COUNTER_BASE) / 8;
      if (index / 64 < NUM_PORTS) begin
        info = '{
            kind: (addr % 8 == 0) ? REG_COUNTER_LOW : REG_COUNTER_HIGH,
            port_number: index / 64,
            class_counter: 1'b1,
            class_number: (index / 8) % 8,
            counter_kind: index % 8,
            default: 0
        };
      end
    end else if (addr >= PORT_COUNTER_BASE && addr < PORT_COUNTER_BASE + MAP_PORTS * 64) begin
      index = (addr - PORT_COUNTER_BASE) / 8;
      if (index / 8 < NUM_PORTS) begin
        info = '{
            kind: (addr % 8 == 0) ? REG_COUNTER_LOW : REG_COUNTER_HIGH,
            port_number: index / 8,
            class_counter: 1'b0,
            counter_kind: index % 8,
            default: 0
        };
      end
    end
    return info;
  endfunction

  // Every read-write register address
  function automatic void rw_addresses(ref int unsigned list[$]);
    list = {ADDR_CLASS_ENABLE, ADDR_SCHED_CTRL, ADDR_PORT_UP_MIN, ADDR_IRQ_ENABLE};
    for (int unsigned c = 0; c < 8; c++) begin
      for (int unsigned offset = 0; offset < 'h18; offset += 4) begin
        list.push_back(CLASS_BASE + CLASS_STRIDE * c + offset);
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned offset = 0; offset < 'h0C; offset += 4) begin
        list.push_back(PORT_BASE + PORT_STRIDE * p + offset);
      end
    end
  endfunction

  function automatic int unsigned class_counter_addr(int unsigned p, int unsigned c,
                                                     int unsigned k);
    return CLASS_COUNTER_BASE + 8 * (64 * p + 8 * c + k);
  endfunction

  function automatic int unsigned port_counter_addr(int unsigned p, int unsigned k);
    return PORT_COUNTER_BASE + 8 * (8 * p + k);
  endfunction

endpackage
