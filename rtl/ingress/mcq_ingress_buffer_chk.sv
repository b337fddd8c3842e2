// Assertions for mcq_ingress_buffer
module mcq_ingress_buffer_chk
  import mcq_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input phase_t phase,
    input port_t  port_id,

    // Issue
    input logic issue_valid,
    input logic issue_plane,
    input logic issue_here,

    // Banks
    input logic [ BEATS-1:0]             read_en,
    input logic                          write_valid,
    input logic [BEAT_W-1:0]             write_bank,
    input logic [       1:0]             plane_reading,
    input logic [       1:0][BEAT_W-1:0] plane_beat,

    // Addresses
    input logic                      alloc_take,
    input ib_addr_t                  alloc_addr,
    input logic                      recycle_valid,
    input ib_addr_t                  recycle_addr,
    input logic                      free_valid,
    input ib_addr_t                  free_addr,
    input logic     [IB_COUNT_W-1:0] free_stored,

    // Read-out starts
    input logic           deq_valid,
    input ib_addr_t       deq_addr,
    input logic     [1:0] plane_busy,
    input ib_addr_t [1:0] plane_addr,

    // Write path
    input logic cell_live,
    input logic cell_decided,
    input logic verdict_valid,
    input logic last_beat_in,
    input logic commit_valid,

    // Queues
    input logic                  enqueue_update,
    input logic                  dequeue_update,
    input logic [IB_COUNT_W-1:0] update_len,
    input logic                  enqueue_head_write,
    input logic                  dequeue_head_write,

    // First-use tag clears
    input logic tag_clear_empty,
    input logic tag_clear_now,

    // Read-out
    input xbar_beat_t [1:0] beat,

    // Disable flush
    input logic drain_valid,
    input logic drain_free_valid,
    input logic readout_free_valid,

    // Order within a VOQ: unicast enqueues, the VOQ of a length update, and
    // the head taken by a dequeue or drain one cycle after its update
    input voq_t                      update_voq,
    input ib_addr_t                  enqueue_addr,
    input logic                      dequeue_valid,
    input logic                      dequeue_dead,
    input ib_addr_t                  dequeue_addr,
    input logic     [NUM_QUEUES-1:0] quarantined,

    // Multicast heads and what the scheduler takes from them
    input class_mask_t                   head_valid,
    input port_mask_t  [NUM_CLASSES-1:0] head_fanout,
    input logic                          advance_valid,
    input class_t                        advance_class,
    input logic                          claim_valid,
    input class_t                        claim_class,
    input port_mask_t                    claim_outputs,
    input logic                          remove_valid,
    input class_t                        remove_class,
    input port_mask_t                    remove_outputs,

    // Multicast enqueues and read-outs of this input, against the unicast
    // cells of the watched VOQ
    input logic                          mcast_enqueue,
    input issue_out_t [NUM_PORTS-1:0]    issue_by_output,
    input ib_addr_t                      mcast_issue_addr,

    // Multicast enqueues against the columns drained by a port disable
    input port_mask_t mcast_enqueue_fanout,
    input port_mask_t port_up,
    input port_mask_t drain_columns
);

  // Assertions armed after reset
  logic armed;

  mcq_reset_arm_chk u_reset_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // Reference: every address handed out and not yet returned
  logic [IB_CELLS-1:0] allocated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
    end else begin
      if (alloc_take) begin
        allocated[alloc_addr] <= 1'b1;
      end
      if (recycle_valid) begin
        allocated[recycle_addr] <= 1'b0;
      end
      if (free_valid) begin
        allocated[free_addr] <= 1'b0;
      end
    end
  end

  // Issue contract
  issue_phase :
  assert property (@(posedge clk) disable iff (!armed)
      issue_valid |-> (issue_plane ? phase == ISSUE_PHASE_B : phase == ISSUE_PHASE_A))
  else $error("mcq_ingress_buffer %0d: plane %0d issue at phase %0d", port_id, issue_plane, phase);

  // Read-outs of live buffers only, and no free under a read-out
  readout_allocated :
  assert property (@(posedge clk) disable iff (!armed) deq_valid |-> allocated[deq_addr])
  else $error("mcq_ingress_buffer %0d: read-out of freed buffer %0d", port_id, deq_addr);

  for (genvar p = 0; p < 2; p++) begin : g_busy
    no_free_while_read :
    assert property (@(posedge clk) disable iff (!armed)
        free_valid && plane_busy[p] |-> plane_addr[p] != free_addr)
    else $error("mcq_ingress_buffer %0d: buffer %0d freed during its read-out", port_id, free_addr);
  end

  no_free_at_readout_start :
  assert property (@(posedge clk) disable iff (!armed)
      free_valid && deq_valid |-> deq_addr != free_addr)
  else
    $error("mcq_ingress_buffer %0d: buffer %0d freed as its read-out starts", port_id, free_addr);

  // Banks
  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    no_bank_collision :
    assert property (@(posedge clk) disable iff (!armed)
        !(read_en[b] && write_valid && (write_bank == BEAT_W'(b))))
    else $error("mcq_ingress_buffer %0d: read and write of bank %0d in one cycle", port_id, b);

    no_read_collision :
    assert property (@(posedge clk) disable iff (!armed)
        !(plane_reading == 2'b11 && plane_beat[0] == BEAT_W'(b) && plane_beat[1] == BEAT_W'(b)))
    else $error("mcq_ingress_buffer %0d: both planes read bank %0d", port_id, b);
  end

  write_parity :
  assert property (@(posedge clk) disable iff (!armed) write_valid |-> phase[0] != write_bank[0])
  else $error("mcq_ingress_buffer %0d: bank %0d written at phase %0d", port_id, write_bank, phase);

  // Addresses
  alloc_unused :
  assert property (@(posedge clk) disable iff (!armed) alloc_take |-> !allocated[alloc_addr])
  else $error("mcq_ingress_buffer %0d: address %0d handed out while in use", port_id, alloc_addr);

  recycle_in_use :
  assert property (@(posedge clk) disable iff (!armed) recycle_valid |-> allocated[recycle_addr])
  else $error("mcq_ingress_buffer %0d: address %0d returned twice", port_id, recycle_addr);

  free_in_use :
  assert property (@(posedge clk) disable iff (!armed) free_valid |-> allocated[free_addr])
  else $error("mcq_ingress_buffer %0d: address %0d freed twice", port_id, free_addr);

  one_return :
  assert property (@(posedge clk) disable iff (!armed)
      !(recycle_valid && free_valid && (recycle_addr == free_addr)))
  else $error("mcq_ingress_buffer %0d: address %0d returned on two paths", port_id, free_addr);

  free_list_room :
  assert property (@(posedge clk) disable iff (!armed) free_valid |-> 32'(free_stored) < IB_CELLS)
  else $error("mcq_ingress_buffer %0d: free list overflow", port_id);

  // Admission verdicts reach the cell in progress before its last beat
  verdict_on_live_cell :
  assert property (@(posedge clk) disable iff (!armed) verdict_valid |-> cell_live && !cell_decided)
  else $error("mcq_ingress_buffer %0d: verdict without an undecided cell", port_id);

  verdict_before_last_beat :
  assert property (@(posedge clk) disable iff (!armed)
      last_beat_in |-> cell_decided || verdict_valid)
  else $error("mcq_ingress_buffer %0d: last beat before the verdict", port_id);

  // Queues
  one_length_update :
  assert property (@(posedge clk) disable iff (!armed) !(enqueue_update && dequeue_update))
  else $error("mcq_ingress_buffer %0d: enqueue and dequeue in one cycle", port_id);

  no_empty_dequeue :
  assert property (@(posedge clk) disable iff (!armed) dequeue_update |-> update_len != '0)
  else $error("mcq_ingress_buffer %0d: dequeue of an empty queue", port_id);

  one_head_write :
  assert property (@(posedge clk) disable iff (!armed) !(enqueue_head_write && dequeue_head_write))
  else $error("mcq_ingress_buffer %0d: two head writes in one cycle", port_id);

  // A first-use tag clear is written within four cycles, before its cell can
  // be enqueued and tagged
  logic [1:0] tag_clear_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || tag_clear_empty || tag_clear_now) begin
      tag_clear_wait <= '0;
    end else if (tag_clear_wait != 2'd3) begin
      tag_clear_wait <= tag_clear_wait + 1'b1;
    end
  end

  tag_clear_prompt :
  assert property (@(posedge clk) disable iff (!armed) tag_clear_wait == 2'd3 |-> tag_clear_now)
  else $error("mcq_ingress_buffer %0d: first-use tag clear waited too long", port_id);

  // Read-outs: four beats back to back, IB_RD_LAT after the issue
  for (genvar p = 0; p < 2; p++) begin : g_plane
    readout_latency :
    assert property (@(posedge clk) disable iff (!armed)
        issue_here && (issue_plane == 1'(p))
        |-> ##IB_RD_LAT beat[p].valid && beat[p].sop)
    else $error("mcq_ingress_buffer %0d: plane %0d read-out late", port_id, p);

    readout_frame :
    assert property (@(posedge clk) disable iff (!armed)
        beat[p].valid && beat[p].sop
        |-> !beat[p].eop
        ##1 (beat[p].valid && !beat[p].sop && !beat[p].eop)
        ##1 (beat[p].valid && !beat[p].sop && !beat[p].eop)
        ##1 (beat[p].valid && !beat[p].sop && beat[p].eop))
    else $error("mcq_ingress_buffer %0d: plane %0d read-out not four beats", port_id, p);

    readout_start :
    assert property (@(posedge clk) disable iff (!armed) beat[p].valid && !beat[p].sop |-> $past(
        beat[p].valid
    ) && !$past(
        beat[p].eop
    ))
    else $error("mcq_ingress_buffer %0d: plane %0d beat outside a read-out", port_id, p);
  end

  // A drain takes only an issue cycle without a unicast issue for this input,
  // and its free never meets a read-out's
  drain_in_free_slot :
  assert property (@(posedge clk) disable iff (!armed) drain_valid |-> !phase[0] && !issue_here)
  else $error("mcq_ingress_buffer %0d: drain beside a unicast issue", port_id);

  drain_free_alone :
  assert property (@(posedge clk) disable iff (!armed) !(drain_free_valid && readout_free_valid))
  else $error("mcq_ingress_buffer %0d: drain free beside a read-out free", port_id);

  // A head whose every output has been claimed or removed leaves within
  // one cycle per class, whether or not its input is still up. Otherwise the
  // clear of a disabled input counts it as a discarded cell although no copy
  // of it is lost there. We mirror each head's residue from the claims and
  // removals, and heads that no claim or removal has touched are left out
  // because a model scheduler may hold those back.
  class_mask_t                        head_seen;
  port_mask_t  [NUM_CLASSES-1:0]      head_left;
  class_mask_t                        head_touched;
  logic        [NUM_CLASSES-1:0][3:0] spent_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_seen    <= '0;
      head_touched <= '0;
      spent_wait   <= '0;
    end else begin
      head_seen <= head_valid;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic       rise;
        port_mask_t taken;
        rise = head_valid[c] && !head_seen[c];
        taken = ((claim_valid && (claim_class == class_t'(c))) ? claim_outputs : '0)
            | ((remove_valid && (remove_class == class_t'(c))) ? remove_outputs : '0);
        head_left[c]    <= (rise ? head_fanout[c] : head_left[c]) & ~taken;
        head_touched[c] <= (head_touched[c] && !rise) || (taken != '0);
        if (head_valid[c] && head_seen[c] && head_touched[c] && (head_left[c] == '0)
            && !(advance_valid && (advance_class == class_t'(c)))) begin
          if (spent_wait[c] != '1) begin
            spent_wait[c] <= spent_wait[c] + 1'b1;
          end
        end else begin
          spent_wait[c] <= '0;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_spent
    spent_head_leaves :
    assert property (@(posedge clk) disable iff (!armed) 32'(spent_wait[c]) < NUM_CLASSES)
    else
      $error(
          "mcq_ingress_buffer %0d: class %0d head has every output taken and has not left",
          port_id,
          c
      );
  end

  // Commits only for cells with an address
  commit_allocated :
  assert property (@(posedge clk) disable iff (!armed) commit_valid |-> $past(write_valid))
  else $error("mcq_ingress_buffer %0d: commit without a write", port_id);

  // Order within a VOQ, on one watched cell at a time: the unicast cell
  // enqueued while the checker is idle is followed with the number of cells
  // ahead of it, and the dequeue or drain that finds none ahead must take its
  // address. A quarantine of the VOQ ends the watch, because it clears the
  // length.
  logic                      watching;
  voq_t                      watch_voq;
  ib_addr_t                  watch_addr;
  logic     [IB_COUNT_W-1:0] watch_ahead;
  logic                      watch_due;
  logic                      watch_take;

  assign watch_take = watching && dequeue_update && update_voq == watch_voq && watch_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching  <= 1'b0;
      watch_due <= 1'b0;
    end else begin
      watch_due <= watch_take;
      if (!watching && enqueue_update) begin
        watching    <= 1'b1;
        watch_voq   <= update_voq;
        watch_addr  <= enqueue_addr;
        watch_ahead <= update_len;
      end else if (watching) begin
        if (watch_take || quarantined[queue_t'(watch_voq)]) begin
          watching <= 1'b0;
        end else if (dequeue_update && update_voq == watch_voq) begin
          watch_ahead <= watch_ahead - 1'b1;
        end
      end
    end
  end

  // Order against multicast, on the same watched cell: no multicast cell
  // enqueued after it may be read out for its output and class before it is
  // dequeued. This checks the outcome of the order masks, the scheduler's
  // visibility rules and the engine together, so a wrong pass of a head
  // fails here and not only at the far end of the crossbar. A unicast cell
  // dequeued in s1 was issued one cycle earlier, and the matchings issue
  // two cycles apart, so the watch has ended before any later issue.
  logic [31:0] enqueue_number;
  logic [31:0] watch_number;
  logic [31:0] mcast_number[IB_CELLS];
  port_t       watch_output;
  class_t      watch_class;
  logic        mcast_overtakes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_number <= '0;
    end else if (enqueue_update || mcast_enqueue) begin
      enqueue_number <= enqueue_number + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mcast_enqueue) begin
      mcast_number[enqueue_addr] <= enqueue_number;
    end
    if (!watching && enqueue_update) begin
      watch_number <= enqueue_number;
    end
  end

  assign watch_output = watch_voq[VOQ_W-1:CLASS_W];
  assign watch_class  = watch_voq[CLASS_W-1:0];

  always_comb begin
    mcast_overtakes = 1'b0;
    if (watching && issue_valid && issue_by_output[watch_output].valid
        && issue_by_output[watch_output].mcast && issue_by_output[watch_output].src == port_id
        && issue_by_output[watch_output].tclass == watch_class
        && !quarantined[queue_t'(watch_voq)]) begin
      mcast_overtakes = $signed(mcast_number[mcast_issue_addr] - watch_number) > 0;
    end
  end

  mcast_behind_unicast :
  assert property (@(posedge clk) disable iff (!armed) !mcast_overtakes)
  else
    $error(
        "mcq_ingress_buffer %0d: multicast cell at %0d read out for VOQ %0d ahead of an older unicast cell",
        port_id,
        mcast_issue_addr,
        watch_voq
    );

  dequeue_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      watch_due |-> dequeue_valid && (dequeue_dead || dequeue_addr == watch_addr))
  else
    $error(
        "mcq_ingress_buffer %0d: VOQ %0d took %0d out of order", port_id, watch_voq, dequeue_addr
    );

  // The order unit notes how many multicast cells name a drained output from
  // its enqueue count, so every cell that still names the output must be
  // enqueued before the drain. A cell keeps an output only if its port was up
  // up to the cell's last beat, and the drain starts FLUSH_DRAIN_CYCLES after
  // port_up falls. A column counts as noted from its drain until the port is
  // up again.
  port_mask_t column_noted;
  port_mask_t noted_now;

  assign noted_now = column_noted | (drain_columns & ~port_up);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_noted <= '0;
    end else begin
      column_noted <= noted_now & ~port_up;
    end
  end

  mcast_enqueue_before_notes :
  assert property (@(posedge clk) disable iff (!armed)
      mcast_enqueue |-> (mcast_enqueue_fanout & noted_now) == '0)
  else
    $error(
        "mcq_ingress_buffer %0d: multicast cell for outputs %h enqueued after the notes of %h",
        port_id,
        mcast_enqueue_fanout,
        noted_now
    );

  // Port flush
  cover_flush_voq_cell_drained :
  cover property (@(posedge clk) disable iff (!armed) drain_valid);

  cover_flush_drained_buffer_freed :
  cover property (@(posedge clk) disable iff (!armed) drain_free_valid);

  cover_flush_mcast_copy_removed :
  cover property (@(posedge clk) disable iff (!armed) remove_valid && remove_outputs != '0);

endmodule
