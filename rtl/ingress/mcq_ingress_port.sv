// Ingress port. The receive pins are registered together with the port
// configuration they are judged by, and one decision stage then frames the beat
// and checks the header of every first beat, so a beat reaches the cell
// interface two cycles after it was on the pins. The framer is idle between
// cells, in a cell while beats 1 to 3 are due, or hunting for the next SOP
// after an error. A cell that fails a check is dropped whole and owes its
// sender one credit, and a forwarded cell killed by framing is aborted. The
// fanout of a forwarded multicast cell loses every output whose port_up is
// low in any cycle up to its last beat, so it is final only with that beat.
module mcq_ingress_port
  import mcq_pkg::*;
(
    input logic                                   clk,
    input port_t                                  port_id,
    input logic                                   rst_n,
    input logic                                   rx_valid,
    input logic                                   rx_sop,
    input logic                                   rx_eop,
    input logic                     [CLASS_W-1:0] rx_vc,
    input logic                     [ DATA_W-1:0] rx_data,
          mcq_cfg_if.unit                         cfg,
          mcq_cell_if.port                        rx_cell,
          mcq_event_if.ingress_port               events
);

  typedef enum logic [1:0] {
    FRAME_IDLE    = 2'd0,
    FRAME_IN_CELL = 2'd1,
    FRAME_HUNT    = 2'd2
  } frame_state_e;

  localparam int unsigned DEST_CMP_W = HDR_DEST_W + 1;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  // Pin register
  logic                                        pin_valid;
  logic                                        pin_sop;
  logic                                        pin_eop;
  class_t                                      pin_vc;
  logic         [     DATA_W-1:0]              pin_data;
  port_mask_t                                  pin_port_up;
  logic         [NUM_CLASSES-1:0][CLASS_W-1:0] pin_class_map;
  class_mask_t                                 pin_class_enable;
  class_mask_t                                 pin_lossless;

  // Header fields
  logic         [      HDR_W-1:0]              header;
  logic                                        hdr_mcast;
  class_t                                      hdr_class;
  logic         [ HDR_DEST_W-1:0]              hdr_dest;
  port_mask_t                                  hdr_fanout;
  logic         [  HDR_CRC_W-1:0]              hdr_crc;
  logic         [  HDR_CRC_W-1:0]              crc_calc;

  // Header checks
  logic                                        own_up;
  class_t                                      mapped_class;
  logic                                        mapped_lossless;
  port_mask_t                                  live_fanout;
  logic                                        dest_in_range;
  logic                                        unicast_bad;
  logic                                        crc_bad;
  logic                                        class_bad;
  logic                                        dest_bad;
  logic                                        check_fail;

  // Framing
  frame_state_e                                frame_state;
  logic         [     BEAT_W-1:0]              beat_index;
  logic                                        cell_forwarding;
  logic                                        in_cell;
  logic                                        last_beat;
  logic                                        sop_beat;
  logic                                        cell_start;
  logic                                        continue_beat;
  logic                                        early_eop;
  logic                                        missing_eop;
  logic                                        stray_beat;
  logic                                        framing_err;
  logic                                        kill_current;
  logic                                        forward_start;
  logic                                        forward_beat;
  logic                                        owe_credit;

  // Pin register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_valid <= 1'b0;
    end else begin
      pin_valid <= rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    pin_sop          <= rx_sop;
    pin_eop          <= rx_eop;
    pin_vc           <= rx_vc;
    pin_data         <= rx_data;
    pin_port_up      <= cfg.port_up;
    pin_class_map    <= cfg.port[port_id].class_map;
    pin_class_enable <= cfg.glb.class_enable;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pin_lossless[c] <= cfg.cls[c].lossless;
    end
  end

  // Header fields
  assign header     = pin_data[HDR_W-1:0];
  assign hdr_mcast  = header[HDR_TYPE_BIT];
  assign hdr_class  = header[HDR_CLASS_LSB+:CLASS_W];
  assign hdr_dest   = header[HDR_DEST_LSB+:HDR_DEST_W];
  assign hdr_fanout = header[HDR_FANOUT_LSB+:NUM_PORTS];
  assign hdr_crc    = header[HDR_CRC_LSB+:HDR_CRC_W];

  mcq_header_crc u_header_crc (
      .message(header[HDR_CRC_MSG_W-1:0]),
      .crc    (crc_calc)
  );

  // Header checks
  assign own_up = pin_port_up[port_id];
  assign crc_bad = crc_calc != hdr_crc;
  assign mapped_class = pin_class_map[hdr_class];
  assign mapped_lossless = pin_lossless[mapped_class];
  assign class_bad = !pin_class_enable[mapped_class] || (mapped_lossless && mapped_class != pin_vc);
  assign live_fanout = hdr_fanout & pin_port_up;
  assign dest_in_range = DEST_CMP_W'(hdr_dest) < DEST_CMP_W'(NUM_PORTS);
  assign unicast_bad = !dest_in_range || !pin_port_up[hdr_dest[PORT_W-1:0]];
  assign dest_bad = hdr_mcast ? live_fanout == '0 : unicast_bad;
  assign check_fail = !own_up || crc_bad || class_bad || dest_bad;

  // Framing
  assign in_cell = frame_state == FRAME_IN_CELL;
  assign last_beat = beat_index == LAST_BEAT;
  assign sop_beat = pin_valid && pin_sop;
  assign cell_start = sop_beat && !pin_eop;
  assign continue_beat = pin_valid && !pin_sop && in_cell && (pin_eop == last_beat);
  assign early_eop = pin_valid && !pin_sop && in_cell && pin_eop && !last_beat;
  assign missing_eop = pin_valid && !pin_sop && in_cell && !pin_eop && last_beat;
  assign stray_beat = pin_valid && !pin_sop && frame_state == FRAME_IDLE;

  // A SOP with EOP inside a cell both kills the cell and is a one-beat cell,
  // and it is counted as one framing error because the event is one pulse.
  assign kill_current = (sop_beat && in_cell) || early_eop || missing_eop;
  assign framing_err = kill_current || (sop_beat && pin_eop) || stray_beat;

  assign forward_start = cell_start && !check_fail;
  assign forward_beat = forward_start || (continue_beat && cell_forwarding);
  assign owe_credit = sop_beat && own_up && (pin_eop || check_fail);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state     <= FRAME_IDLE;
      beat_index      <= '0;
      cell_forwarding <= 1'b0;
    end else if (pin_valid) begin
      if (pin_sop) begin
        frame_state     <= pin_eop ? FRAME_IDLE : FRAME_IN_CELL;
        beat_index      <= BEAT_W'(1);
        cell_forwarding <= forward_start;
      end else begin
        case (frame_state)
          FRAME_IDLE: frame_state <= FRAME_HUNT;
          FRAME_IN_CELL: begin
            if (pin_eop) begin
              frame_state <= FRAME_IDLE;
            end else if (last_beat) begin
              frame_state <= FRAME_HUNT;
            end
            beat_index <= beat_index + 1'b1;
          end
          default: frame_state <= FRAME_HUNT;
        endcase
      end
    end
  end

  // Cell interface and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_cell.beat_valid        <= 1'b0;
      rx_cell.beat_sop          <= 1'b0;
      rx_cell.beat_eop          <= 1'b0;
      rx_cell.abort             <= 1'b0;
      rx_cell.drop_credit_valid <= 1'b0;
      rx_cell.drop_credit_vc    <= '0;
      events.ingress            <= '0;
    end else begin
      rx_cell.beat_valid           <= forward_beat;
      rx_cell.beat_sop             <= forward_start;
      rx_cell.beat_eop             <= continue_beat && cell_forwarding && pin_eop;
      rx_cell.abort                <= kill_current && cell_forwarding;
      rx_cell.drop_credit_valid    <= owe_credit;
      rx_cell.drop_credit_vc       <= pin_vc;
      events.ingress.framing_err   <= framing_err;
      events.ingress.disabled_drop <= cell_start && !own_up;
      events.ingress.crc_err       <= cell_start && own_up && crc_bad;
      events.ingress.class_err     <= cell_start && own_up && !crc_bad && class_bad;
      events.ingress.nodest_drop   <= cell_start && own_up && !crc_bad && !class_bad && dest_bad;
      events.ingress.nodest_class  <= mapped_class;
    end
  end

  always_ff @(posedge clk) begin
    if (pin_valid) begin
      rx_cell.beat_data <= pin_data;
    end
  end

  // Info is held from the first beat to the last, except that the fanout
  // drops outputs that go down while the cell arrives, idle cycles included
  always_ff @(posedge clk) begin
    if (forward_start) begin
      rx_cell.info.mcast    <= hdr_mcast;
      rx_cell.info.dest     <= hdr_dest[PORT_W-1:0];
      rx_cell.info.tclass   <= mapped_class;
      rx_cell.info.vc       <= pin_vc;
      rx_cell.info.lossless <= mapped_lossless;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_start) begin
      rx_cell.info.fanout <= live_fanout;
    end else if (in_cell && cell_forwarding) begin
      rx_cell.info.fanout <= rx_cell.info.fanout & pin_port_up;
    end
  end

endmodule
