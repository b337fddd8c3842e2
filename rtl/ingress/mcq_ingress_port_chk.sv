// Assertions for mcq_ingress_port
module mcq_ingress_port_chk
  import mcq_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pin_valid,
    input logic                         pin_sop,
    input logic                         own_up,
    input port_mask_t                   pin_port_up,
    input logic                         frame_idle,
    input logic                         frame_in_cell,
    input logic                         frame_hunt,
    input logic            [BEAT_W-1:0] beat_index,
    input logic                         cell_forwarding,
    input logic                         beat_valid,
    input logic                         beat_sop,
    input logic                         beat_eop,
    input cell_info_t                   info,
    input logic                         abort,
    input logic                         drop_credit_valid,
    input ingress_events_t              ingress_events
);

  // Assertions armed after reset
  logic armed;

  mcq_reset_arm_chk u_reset_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // Output cell tracking
  logic              out_in_cell;
  logic [BEAT_W-1:0] out_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_in_cell <= 1'b0;
      out_beats   <= '0;
    end else if (beat_valid && beat_sop) begin
      out_in_cell <= 1'b1;
      out_beats   <= BEAT_W'(1);
    end else if (abort || (beat_valid && beat_eop)) begin
      out_in_cell <= 1'b0;
    end else if (beat_valid) begin
      out_beats <= out_beats + 1'b1;
    end
  end

  // Framing state
  a_frame_state_onehot :
  assert property (@(posedge clk) disable iff (!armed) $onehot(
      {frame_idle, frame_in_cell, frame_hunt}
  ));

  a_beat_index_in_cell :
  assert property (@(posedge clk) disable iff (!armed) frame_in_cell |-> beat_index != '0);

  a_forwarding_in_cell :
  assert property (@(posedge clk) disable iff (!armed)
    beat_valid && !beat_eop |-> frame_in_cell && cell_forwarding);

  // Cell interface
  a_control_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {beat_valid, beat_sop, beat_eop, abort, drop_credit_valid, ingress_events}
  ));

  a_sop_eop_need_valid :
  assert property (@(posedge clk) disable iff (!armed) (beat_sop || beat_eop) |-> beat_valid);

  a_no_one_beat_cell :
  assert property (@(posedge clk) disable iff (!armed) !(beat_sop && beat_eop));

  a_sop_outside_cell :
  assert property (@(posedge clk) disable iff (!armed) beat_valid && beat_sop |-> !out_in_cell || abort);

  a_beat_inside_cell :
  assert property (@(posedge clk) disable iff (!armed)
    beat_valid && !beat_sop |-> out_in_cell && !abort);

  a_eop_on_last_beat :
  assert property (@(posedge clk) disable iff (!armed)
    beat_valid && !beat_sop |-> beat_eop == (out_beats == BEAT_W'(BEATS - 1)));

  a_abort_inside_cell :
  assert property (@(posedge clk) disable iff (!armed) abort |-> out_in_cell);

  // The fanout only loses outputs, and never keeps one that was down on the
  // pins in a cycle of its cell
  cell_info_t info_fixed;
  port_mask_t last_fanout;
  port_mask_t last_pin_up;
  logic       last_in_cell;

  always_comb begin
    info_fixed = info;
    info_fixed.fanout = '0;
  end

  always_ff @(posedge clk) begin
    last_fanout  <= info.fanout;
    last_pin_up  <= pin_port_up;
    last_in_cell <= frame_in_cell && cell_forwarding;
  end

  a_info_stable :
  assert property (@(posedge clk) disable iff (!armed)
    out_in_cell && !(beat_valid && beat_sop) |-> $stable(
      info_fixed
  ));

  a_fanout_narrows :
  assert property (@(posedge clk) disable iff (!armed)
    out_in_cell && !(beat_valid && beat_sop) |-> (info.fanout & ~last_fanout) == '0);

  a_fanout_down_removed :
  assert property (@(posedge clk) disable iff (!armed)
    last_in_cell |-> (info.fanout & ~last_pin_up) == '0);

  // One credit or one forwarded cell per SOP taken while the port was up
  a_sop_disposed_once :
  assert property (@(posedge clk) disable iff (!armed)
    pin_valid && pin_sop && own_up |=> beat_sop ^ drop_credit_valid);

  a_no_credit_port_down :
  assert property (@(posedge clk) disable iff (!armed)
    !(pin_valid && pin_sop && own_up) |=> !beat_sop && !drop_credit_valid);

  // One header verdict per cell
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      {
        ingress_events.crc_err,
        ingress_events.class_err,
        ingress_events.nodest_drop,
        ingress_events.disabled_drop
      }
  ));

  a_verdict_drops :
  assert property (@(posedge clk) disable iff (!armed)
    (ingress_events.crc_err || ingress_events.class_err || ingress_events.nodest_drop)
    |-> drop_credit_valid && !beat_sop);

endmodule
