// Input buffer write path. Beat b of a cell is written only in a cycle whose
// phase parity differs from b's, because the two read-outs use the banks of
// the phase's own parity. Every beat is written from the write register in
// the cycle after it is placed there, so the verdict and the framing reach
// only flops. A beat that would meet the wrong parity waits one cycle in the
// skid register, and the beat after it then always finds its bank free. A
// cell takes its address with its first beat and is committed to its queue,
// with the fanout shown on its last beat, in the cycle after that beat is
// written.
module mcq_ingress_buffer_write
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            phase_odd,
          mcq_cell_if.sink rx_cell,

    // Addresses
    input  logic     alloc_ready,
    input  ib_addr_t alloc_addr,
    output logic     alloc_take,
    output logic     recycle_valid,
    output ib_addr_t recycle_addr,

    // Admission
    output logic       no_buffer,
    input  logic       verdict_valid,
    input  logic       verdict_admit,
    input  cell_attr_t verdict_attr,

    // Bank write, from flops
    output logic                       write_valid,
    output logic     [     BEAT_W-1:0] write_bank,
    output ib_addr_t                   write_addr,
    output logic     [BEAT_CODE_W-1:0] write_data,

    // Cell complete in the banks
    output logic    commit_valid,
    output commit_t commit
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  // Incoming beat
  logic                         sop;
  logic                         abort_live;
  logic                         beat_in;
  logic       [     BEAT_W-1:0] beat_index;
  logic       [BEAT_CODE_W-1:0] beat_code;
  logic                         refused_now;
  logic                         admitted_now;
  logic                         handoff;
  logic                         new_has_addr;
  ib_addr_t                     new_addr;
  logic                         beat_has_addr;
  ib_addr_t                     beat_addr;
  logic                         bank_free_next;
  logic                         in_write;
  logic                         in_hold;

  // Cell in progress
  logic                         cell_live;
  logic                         cell_has_addr;
  ib_addr_t                     cell_addr;
  logic                         cell_decided;
  logic                         cell_admitted;
  cell_attr_t                   cell_attr;
  logic       [     BEAT_W-1:0] cell_beat;
  queue_t                       cell_queue;
  logic                         cell_mcast;
  port_mask_t                   cell_fanout;
  class_t                       cell_class;

  // Skid register
  logic                         skid_valid;
  logic       [     BEAT_W-1:0] skid_bank;
  ib_addr_t                     skid_addr;
  logic       [BEAT_CODE_W-1:0] skid_data;
  logic                         skid_commit;
  logic                         skid_take;
  logic                         last_commit;

  // Write register
  logic                         commit_load;
  logic                         write_commit;

  // Lane encoders
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mcq_secded_enc #(
        .DATA_W(LANE_W)
    ) u_encode (
        .data(rx_cell.beat_data[lane*LANE_W+:LANE_W]),
        .code(beat_code[lane*LANE_CODE_W+:LANE_CODE_W])
    );
  end

  // Beat classification. A beat other than a first beat that comes with an
  // abort belongs to the killed cell and is dropped.
  assign sop = rx_cell.beat_valid && rx_cell.beat_sop;
  assign abort_live = rx_cell.abort && cell_live;
  assign beat_in = sop || (rx_cell.beat_valid && cell_live && !rx_cell.abort);
  assign beat_index = sop ? '0 : cell_beat;

  // Verdict on the cell in progress
  assign refused_now = verdict_valid && !verdict_admit;
  assign admitted_now = cell_decided ? cell_admitted : (verdict_valid && verdict_admit);

  // A cell that starts with the abort of the one before takes over its address
  assign handoff = sop && abort_live && cell_has_addr && !refused_now;
  assign alloc_take = sop && !handoff && alloc_ready;
  assign new_has_addr = handoff || alloc_ready;
  assign new_addr = handoff ? cell_addr : alloc_addr;

  assign beat_has_addr = sop ? new_has_addr : (cell_has_addr && !refused_now);
  assign beat_addr = sop ? new_addr : cell_addr;

  // Addresses handed back at once
  assign recycle_valid = cell_live && cell_has_addr && (refused_now || abort_live) && !handoff;
  assign recycle_addr = cell_addr;

  // Skid and write register. The write register is written to its bank in
  // the next cycle, so a beat enters it only when its bank is free then.
  // An abort drops the skid beat, because the first beat that may come with
  // it needs the bank parity of that beat. A skid beat of a refused cell
  // still moves on, which keeps the verdict off the data select. Its address
  // goes back to the allocator in this cycle and cannot be handed out before
  // the next, and every later write comes behind this one, so the stale beat
  // is overwritten before the address is read.
  assign bank_free_next = phase_odd == beat_index[0];
  assign skid_take = skid_valid && !abort_live;
  assign in_write = beat_in && beat_has_addr && !skid_take && bank_free_next;
  assign in_hold = beat_in && beat_has_addr && !in_write;
  assign last_commit = (beat_index == LAST_BEAT) && admitted_now;
  assign commit_load = (skid_take && skid_commit) || (in_write && last_commit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid   <= 1'b0;
      write_valid  <= 1'b0;
      write_commit <= 1'b0;
    end else begin
      skid_valid   <= in_hold;
      write_valid  <= skid_take || in_write;
      write_commit <= commit_load;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_cell.beat_valid) begin
      skid_bank   <= beat_index;
      skid_addr   <= beat_addr;
      skid_data   <= beat_code;
      skid_commit <= last_commit;
    end
    if (skid_valid || rx_cell.beat_valid) begin
      write_bank <= skid_take ? skid_bank : beat_index;
      write_addr <= skid_take ? skid_addr : beat_addr;
      write_data <= skid_take ? skid_data : beat_code;
    end
  end

  // Cell in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_live     <= 1'b0;
      cell_has_addr <= 1'b0;
      cell_decided  <= 1'b0;
      cell_admitted <= 1'b0;
      cell_beat     <= '0;
      no_buffer     <= 1'b0;
    end else begin
      no_buffer <= sop && !new_has_addr;
      if (verdict_valid) begin
        cell_decided  <= 1'b1;
        cell_admitted <= verdict_admit;
      end
      if (refused_now) begin
        cell_has_addr <= 1'b0;
      end
      if (abort_live) begin
        cell_live     <= 1'b0;
        cell_has_addr <= 1'b0;
      end else if (beat_in) begin
        cell_beat <= cell_beat + 1'b1;
        if (beat_index == LAST_BEAT) begin
          cell_live <= 1'b0;
        end
      end
      if (sop) begin
        cell_live     <= 1'b1;
        cell_has_addr <= new_has_addr;
        cell_decided  <= 1'b0;
        cell_beat     <= BEAT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sop) begin
      cell_addr  <= new_addr;
      cell_queue <= queue_of(rx_cell.info.mcast, rx_cell.info.dest, rx_cell.info.tclass);
      cell_mcast <= rx_cell.info.mcast;
      cell_class <= rx_cell.info.tclass;
    end
    if (rx_cell.beat_valid) begin
      cell_fanout <= rx_cell.info.fanout;
    end
    if (verdict_valid) begin
      cell_attr <= verdict_attr;
    end
  end

  // Commit in the cycle after the last beat of an admitted cell is written.
  // The record is taken as that beat enters the write register, where the
  // cell fields still hold its cell, because a skid beat moves on in the
  // cycle after it arrived and the next first beat can arrive no earlier than
  // that. It is held until the next commit, at least four cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= 1'b0;
    end else begin
      commit_valid <= write_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_load) begin
      commit.addr <= skid_take ? skid_addr : beat_addr;
      commit.queue_index <= cell_queue;
      commit.mcast <= cell_mcast;
      commit.fanout <= skid_take ? cell_fanout : rx_cell.info.fanout;
      commit.tclass <= cell_class;
      commit.attr <= cell_decided ? cell_attr : verdict_attr;
    end
  end

endmodule
