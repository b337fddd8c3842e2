// Short top-level test for the gate netlist and the RTL alike. It resets the
// switch from unknown state, checks that the control outputs are known from
// the reset on, enables every port over APB and sends a few unicast cells,
// each of which must leave its output once and unchanged. The bench keeps to
// constructs that Icarus and the RTL simulator both take.
`timescale 1ns / 1ps

`ifndef MCQ_NUM_PORTS
`define MCQ_NUM_PORTS 4
`endif

module mcq_gate_tb;

  localparam int PORTS = `MCQ_NUM_PORTS;
  localparam int DATA_W = 512;
  localparam int CLASS_W = 3;
  localparam int CELLS_PER_INPUT = 3;
  localparam int CELLS = PORTS * CELLS_PER_INPUT;
  localparam int RESET_CYCLES = 8;
  // Control outputs must be known from this cycle of the reset on, after the
  // two synchronizer stages, the units' reset registers and the reset edge of
  // the units
  localparam int KNOWN_FROM = 6;
  localparam int PORT_UP_LIMIT = 400;
  localparam int WATCHDOG_CYCLES = 4000;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_PARAMS = 16'h0004;
  localparam logic [15:0] REG_PORT_UP_MIN = 16'h0010;
  localparam logic [15:0] REG_PORT_BASE = 16'h0800;
  localparam logic [31:0] ID_VALUE = 32'h4D43_5131;
  localparam int PORT_UP_MIN = 8;

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;

  logic [PORTS-1:0] rx_valid;
  logic [PORTS-1:0] rx_sop;
  logic [PORTS-1:0] rx_eop;
  logic [PORTS*CLASS_W-1:0] rx_vc;
  logic [PORTS*DATA_W-1:0] rx_data;
  logic [PORTS-1:0] rx_credit_valid;
  logic [PORTS*CLASS_W-1:0] rx_credit_vc;
  logic [PORTS-1:0] tx_valid;
  logic [PORTS-1:0] tx_sop;
  logic [PORTS-1:0] tx_eop;
  logic [PORTS*CLASS_W-1:0] tx_vc;
  logic [PORTS*DATA_W-1:0] tx_data;
  logic [PORTS-1:0] tx_credit_valid;
  logic [PORTS*CLASS_W-1:0] tx_credit_vc;
  logic [PORTS-1:0] port_up;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  mcq_top u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .preset_n       (preset_n),
      .rx_valid       (rx_valid),
      .rx_sop         (rx_sop),
      .rx_eop         (rx_eop),
      .rx_vc          (rx_vc),
      .rx_data        (rx_data),
      .rx_credit_valid(rx_credit_valid),
      .rx_credit_vc   (rx_credit_vc),
      .tx_valid       (tx_valid),
      .tx_sop         (tx_sop),
      .tx_eop         (tx_eop),
      .tx_vc          (tx_vc),
      .tx_data        (tx_data),
      .tx_credit_valid(tx_credit_valid),
      .tx_credit_vc   (tx_credit_vc),
      .port_up        (port_up),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  logic checking_known = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Header and payload

  function automatic logic [15:0] crc16(input logic [111:0] message, input int bytes);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int index = 0; index < bytes; index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        logic feedback;
        feedback = crc[15] ^ message[8*index+bit_index];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  // Cell k of input i goes to output (i + 1 + k) mod PORTS, so every output
  // takes cells from more than one input
  function automatic int destination(input int input_port, input int number);
    return (input_port + 1 + number) % PORTS;
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] state;
    state = value ^ 32'h9E37_79B9;
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic [DATA_W-1:0] cell_beat(input int input_port, input int number,
                                                   input int beat);
    logic [DATA_W-1:0] data;
    logic [111:0] header;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[32*word+:32] = mix({input_port[7:0], number[7:0], beat[7:0], word[7:0]});
    end
    if (beat == 0) begin
      header = data[111:0];
      header[0] = 1'b0;
      header[3:1] = 3'd0;
      header[8:4] = destination(input_port, number);
      header[55:48] = input_port[7:0];
      header[63:56] = number[7:0];
      data[111:0] = header;
      data[127:112] = crc16(header, 14);
    end
    return data;
  endfunction

  // APB master

  task automatic apb_access(input logic write, input logic [15:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int wait_cycles;
    @(negedge clk);
    paddr = address;
    pwrite = write;
    pwdata = data;
    pstrb = 4'hF;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (pready !== 1'b1 && wait_cycles < 64) begin
      wait_cycles++;
      @(posedge clk);
    end
    if (pready !== 1'b1) fail($sformatf("APB access to 0x%04h never completed", address));
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, address, data, unused, error);
    if (error !== 1'b0) fail($sformatf("APB write to 0x%04h gave pslverr %b", address, error));
  endtask

  task automatic apb_read_check(input logic [15:0] address, input logic [31:0] expected);
    logic [31:0] value;
    logic error;
    apb_access(1'b0, address, 32'h0, value, error);
    if (error !== 1'b0) fail($sformatf("APB read of 0x%04h gave pslverr %b", address, error));
    if (value !== expected)
      fail($sformatf("APB read of 0x%04h gave 0x%08h, expected 0x%08h", address, value, expected));
  endtask

  // Control outputs known

  always @(posedge clk) begin
    if (checking_known) begin
      if ((^port_up) === 1'bx) fail($sformatf("port_up unknown (%b)", port_up));
      if ((^tx_valid) === 1'bx) fail($sformatf("tx_valid unknown (%b)", tx_valid));
      if ((^rx_credit_valid) === 1'bx) fail($sformatf("rx_credit_valid unknown (%b)", rx_credit_valid));
      if ((^{pready, pslverr, irq}) === 1'bx)
        fail($sformatf("pready, pslverr, irq unknown (%b %b %b)", pready, pslverr, irq));
    end
  end

  // Receivers

  logic [CELLS-1:0] received = '0;
  int received_count = 0;
  int rx_beat[PORTS];
  int rx_input[PORTS];
  int rx_number[PORTS];

  function automatic int oldest_pending(input int input_port, input int output_port);
    for (int number = 0; number < CELLS_PER_INPUT; number++) begin
      if (destination(input_port, number) == output_port &&
          !received[input_port*CELLS_PER_INPUT+number]) begin
        return number;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (checking_known && tx_valid[port] === 1'b1) begin
        logic [DATA_W-1:0] data;
        data = tx_data[DATA_W*port+:DATA_W];
        if ((^{data, tx_vc[CLASS_W*port+:CLASS_W], tx_sop[port], tx_eop[port]}) === 1'bx) begin
          fail($sformatf("unknown beat on output %0d", port));
        end else if (!tx_sop[port] && rx_beat[port] == 0) begin
          fail($sformatf("output %0d: beat outside a cell", port));
        end else if (tx_sop[port]) begin
          int input_port;
          int number;
          if (rx_beat[port] != 0) fail($sformatf("output %0d: start of cell inside a cell", port));
          input_port = data[55:48];
          number = data[63:56];
          if (input_port >= PORTS || number >= CELLS_PER_INPUT) begin
            fail($sformatf("output %0d: cell with unknown tag %0d.%0d", port, input_port, number));
            rx_beat[port] = -1;
          end else begin
            if (destination(input_port, number) != port)
              fail($sformatf("cell %0d.%0d left output %0d", input_port, number, port));
            else if (oldest_pending(input_port, port) != number)
              fail($sformatf("cell %0d.%0d out of order or repeated on output %0d", input_port,
                             number, port));
            rx_input[port] = input_port;
            rx_number[port] = number;
            rx_beat[port] = 0;
          end
        end
        if ((^data) !== 1'bx && rx_beat[port] >= 0 && (tx_sop[port] || rx_beat[port] > 0)) begin
          if (data !== cell_beat(rx_input[port], rx_number[port], rx_beat[port]))
            fail($sformatf("cell %0d.%0d beat %0d changed on output %0d", rx_input[port],
                           rx_number[port], rx_beat[port], port));
          if (tx_vc[CLASS_W*port+:CLASS_W] !== 3'd0)
            fail($sformatf("output %0d: tx_vc %0d for a class 0 cell", port,
                           tx_vc[CLASS_W*port+:CLASS_W]));
          if (tx_eop[port] !== (rx_beat[port] == 3))
            fail($sformatf("output %0d: tx_eop %b on beat %0d", port, tx_eop[port], rx_beat[port]));
          if (rx_beat[port] == 3) begin
            if (!received[rx_input[port]*CELLS_PER_INPUT+rx_number[port]]) begin
              received[rx_input[port]*CELLS_PER_INPUT+rx_number[port]] = 1'b1;
              received_count++;
            end
            rx_beat[port] = 0;
          end else begin
            rx_beat[port]++;
          end
        end
      end
    end
  end

  // Senders

  task automatic send_cells();
    for (int number = 0; number < CELLS_PER_INPUT; number++) begin
      for (int beat = 0; beat < 4; beat++) begin
        @(negedge clk);
        for (int port = 0; port < PORTS; port++) begin
          rx_valid[port] = 1'b1;
          rx_sop[port] = (beat == 0);
          rx_eop[port] = (beat == 3);
          rx_vc[CLASS_W*port+:CLASS_W] = 3'd0;
          rx_data[DATA_W*port+:DATA_W] = cell_beat(port, number, beat);
        end
      end
      // Idle cycles between cells
      for (int gap = 0; gap < 4; gap++) begin
        @(negedge clk);
        rx_valid = '0;
        rx_sop = '0;
        rx_eop = '0;
      end
    end
  endtask

  initial begin
    int start;
    logic [111:0] check_header;

    // CRC check value of "123456789", byte 0 first
    check_header = '0;
    for (int index = 0; index < 9; index++) check_header[8*index+:8] = 8'h31 + index;
    if (crc16(check_header, 9) !== 16'h29B1)
      fail($sformatf("CRC check value 0x%04h", crc16(check_header, 9)));

    for (int port = 0; port < PORTS; port++) rx_beat[port] = 0;
    rst_n = 1'b0;
    preset_n = 1'b0;
    rx_valid = '0;
    rx_sop = '0;
    rx_eop = '0;
    rx_vc = '0;
    rx_data = '0;
    tx_credit_valid = '0;
    tx_credit_vc = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Reset from unknown state
    for (int index = 0; index < RESET_CYCLES; index++) begin
      @(negedge clk);
      if (index == KNOWN_FROM) checking_known = 1'b1;
    end
    rst_n = 1'b1;
    preset_n = 1'b1;
    repeat (4) @(negedge clk);
    if (port_up !== '0) fail($sformatf("port_up %b after reset", port_up));

    apb_read_check(REG_ID, ID_VALUE);
    apb_read_check(REG_PARAMS, {16'd1024, 8'd8, 8'(PORTS)});
    apb_write(REG_PORT_UP_MIN, PORT_UP_MIN);
    for (int port = 0; port < PORTS; port++) apb_write(REG_PORT_BASE + 16'(32 * port), 32'h1);

    start = cycle;
    while (port_up !== '1 && cycle - start < PORT_UP_LIMIT) @(negedge clk);
    if (port_up !== '1) fail($sformatf("port_up %b %0d cycles after enable", port_up, PORT_UP_LIMIT));

    send_cells();

    start = cycle;
    while (received_count < CELLS && cycle - start < WATCHDOG_CYCLES) @(negedge clk);
    if (received_count < CELLS)
      fail($sformatf("%0d of %0d cells left the switch within %0d cycles", received_count, CELLS,
                     WATCHDOG_CYCLES));
    // Nothing more may leave
    repeat (64) @(negedge clk);

    if (errors == 0) $display("PASS gate_unicast");
    else $display("FAIL gate_unicast: %0d errors", errors);
    $finish;
  end

endmodule
