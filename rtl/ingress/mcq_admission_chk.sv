// Assertions for mcq_admission
module mcq_admission_chk
  import mcq_pkg::*;
#(
    parameter int unsigned PENDING_W = IB_COUNT_W + 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input port_t                                   port_id,
    input logic                                    port_up,
    input logic                                    sop,
    input logic                                    abort,
    input logic                                    cell_live,
    input logic                                    cell_decided,
    input logic                                    s1_valid,
    input logic                                    s2_valid,
    input logic                                    s2_killed,
    input logic                                    verdict_valid,
    input logic                                    verdict_live,
    input logic                                    verdict_admit,
    input logic                                    drop_event,
    input logic                                    admitted_cell,
    input logic                                    uncommitted_valid,
    input logic                                    commit_valid,
    input logic  [NUM_CLASSES-1:0][IB_COUNT_W-1:0] occupancy,
    input logic  [NUM_CLASSES-1:0]                 occupancy_inc,
    input logic  [NUM_CLASSES-1:0][           1:0] occupancy_dec,
    input logic  [ IB_COUNT_W-1:0]                 lossy_stored,
    input logic                                    lossy_inc,
    input logic  [            1:0]                 lossy_dec,
    input logic  [NUM_CLASSES-1:0][ PENDING_W-1:0] pending,
    input logic  [NUM_CLASSES-1:0][ PENDING_W-1:0] advertise,
    input logic  [NUM_CLASSES-1:0][           1:0] credit_in,
    input logic  [NUM_CLASSES-1:0]                 credit_sent,
    input logic                                    rx_credit_valid
);

  // Assertions armed after reset
  logic armed;

  mcq_reset_arm_chk u_reset_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam int unsigned SUM_W = PENDING_W + 2;

  // $past reaches back three cycles, so wait that long after reset
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 2'd3) begin
      settled <= settled + 1'b1;
    end
  end

  // Every cell that reaches admission has passed the port's checks, so each
  // first beat gets exactly one verdict three cycles later, aborted or not
  verdict_per_cell :
  assert property (@(posedge clk) disable iff (!armed || settled != 2'd3) verdict_valid == $past(
      sop, 3
  ))
  else $error("mcq_admission %0d: verdict out of step with the first beat", port_id);

  // Each refusal is counted once, in the next cycle
  drop_event_per_refusal :
  assert property (@(posedge clk) disable iff (!armed || settled == 2'd0) drop_event == $past(
      verdict_valid && !verdict_admit
  ))
  else $error("mcq_admission %0d: drop event out of step with the refusals", port_id);

  // The buffer only sees the verdict of a cell not aborted before it
  verdict_live_timing :
  assert property (@(posedge clk) disable iff (!armed || settled != 2'd3) verdict_live == ($past(
      sop, 3
  ) && !$past(
      abort, 2
  ) && !$past(
      abort, 1
  )))
  else $error("mcq_admission %0d: buffer verdict out of step with the first beat", port_id);

  verdict_on_live_cell :
  assert property (@(posedge clk) disable iff (!armed) verdict_live |-> cell_live && !cell_decided)
  else $error("mcq_admission %0d: verdict without an undecided cell", port_id);

  // A later first beat one cycle behind means the abort that came with it
  // ended the cell in stage 2
  stage_two_killed :
  assert property (@(posedge clk) disable iff (!armed) s1_valid && s2_valid |-> s2_killed)
  else $error("mcq_admission %0d: two live cells in the verdict pipeline", port_id);

  // At most one admitted cell is on its way into its queue
  one_uncommitted :
  assert property (@(posedge clk) disable iff (!armed)
      admitted_cell |-> !uncommitted_valid || commit_valid)
  else $error("mcq_admission %0d: two admitted cells not yet committed", port_id);

  // Stored cell counts
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    occupancy_no_underflow :
    assert property (@(posedge clk) disable iff (!armed)
        (IB_COUNT_W + 1)'(occupancy[c]) + (IB_COUNT_W + 1)'(occupancy_inc[c])
        >= (IB_COUNT_W + 1)'(occupancy_dec[c]))
    else $error("mcq_admission %0d: class %0d occupancy below zero", port_id, c);

    occupancy_in_range :
    assert property (@(posedge clk) disable iff (!armed) 32'(occupancy[c]) <= IB_CELLS)
    else $error("mcq_admission %0d: class %0d occupancy %0d", port_id, c, occupancy[c]);

    pending_no_overflow :
    assert property (@(posedge clk) disable iff (!armed)
        SUM_W'(pending[c]) + SUM_W'(advertise[c]) + SUM_W'(credit_in[c]) < SUM_W'(1 << PENDING_W))
    else $error("mcq_admission %0d: class %0d pending credits overflow", port_id, c);

    credit_from_pending :
    assert property (@(posedge clk) disable iff (!armed) credit_sent[c] |-> pending[c] != '0)
    else $error("mcq_admission %0d: class %0d credit sent from nothing", port_id, c);
  end

  lossy_no_underflow :
  assert property (@(posedge clk) disable iff (!armed)
      (IB_COUNT_W + 1)'(lossy_stored) + (IB_COUNT_W + 1)'(lossy_inc)
      >= (IB_COUNT_W + 1)'(lossy_dec))
  else $error("mcq_admission %0d: lossy count below zero", port_id);

  // Credits only while the port is up
  credit_port_up :
  assert property (@(posedge clk) disable iff (!armed) rx_credit_valid |-> port_up)
  else $error("mcq_admission %0d: credit while port_up is low", port_id);

  pending_cleared :
  assert property (@(posedge clk) disable iff (!armed) !port_up |=> pending == '0)
  else $error("mcq_admission %0d: credits kept across port_up low", port_id);

endmodule
