// Input buffer read-out of both planes. A dequeued cell reads bank 0 in the
// cycle its head address is known and banks 1 to 3 in the three cycles after.
// Each word is corrected in the cycle after its read and shown on the plane's
// read-out one cycle later. Once bank 3 has been read a unicast buffer is
// freed, and a multicast read-out drops its claim's reference instead.
module mcq_ingress_buffer_read
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dequeued cells, attributes one cycle later
    input logic       deq_valid,
    input logic       deq_plane,
    input ib_addr_t   deq_addr,
    input class_t     deq_class,
    input logic       deq_mcast,
    input ref_index_t deq_entry,
    input cell_attr_t deq_attr,
    // Read-out of a match for a quarantined queue: no cell, sent poisoned
    input logic       deq_empty,

    // Bank reads
    output logic     [BEATS-1:0]                  read_en,
    output ib_addr_t [BEATS-1:0]                  read_addr,
    input  logic     [BEATS-1:0][BEAT_CODE_W-1:0] read_data,

    mcq_beat_if.src readout,

    // Freed buffers
    output logic       free_valid,
    output ib_addr_t   free_addr,
    output class_t     free_class,
    output cell_attr_t free_attr,

    // Multicast read-outs ended
    output logic       done_valid,
    output ref_index_t done_entry,

    // Data errors, one event per read-out
    output logic ecc_corrected,
    output logic ecc_uncorrected,
    output ecc_where_t ecc_where
);

  localparam int unsigned PLANES = 2;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  // Bank sequencing
  logic       [PLANES-1:0]                  start;
  logic       [PLANES-1:0]                  reading;
  logic       [PLANES-1:0][     BEAT_W-1:0] read_beat;
  ib_addr_t   [PLANES-1:0]                  plane_addr;
  logic       [PLANES-1:0]                  busy;
  logic       [PLANES-1:0][     BEAT_W-1:0] next_beat;
  ib_addr_t   [PLANES-1:0]                  cell_addr;
  class_t     [PLANES-1:0]                  cell_class;
  logic       [PLANES-1:0]                  cell_mcast;
  ref_index_t [PLANES-1:0]                  cell_entry;
  cell_attr_t [PLANES-1:0]                  cell_attr;
  logic       [PLANES-1:0]                  attr_load;
  logic       [PLANES-1:0]                  cell_empty;

  // Correction
  logic       [PLANES-1:0]                  data_valid;
  logic       [PLANES-1:0][     BEAT_W-1:0] data_beat;
  logic       [PLANES-1:0][BEAT_CODE_W-1:0] data_code;
  logic       [PLANES-1:0][     DATA_W-1:0] data_fixed;
  logic       [PLANES-1:0][      LANES-1:0] lane_single;
  logic       [PLANES-1:0][      LANES-1:0] lane_double;
  logic       [PLANES-1:0]                  seen_single;
  logic       [PLANES-1:0]                  seen_double;
  logic       [PLANES-1:0]                  cell_done;

  // Read-out registers
  logic       [PLANES-1:0]                  out_valid;
  xbar_beat_t [PLANES-1:0]                  out_beat;

  // Bank requests. The two planes read banks of one parity, never the same bank.
  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      start[p]      = deq_valid && (deq_plane == 1'(p));
      reading[p]    = start[p] || busy[p];
      read_beat[p]  = start[p] ? '0 : next_beat[p];
      plane_addr[p] = start[p] ? deq_addr : cell_addr[p];
    end
    for (int b = 0; b < BEATS; b++) begin
      read_en[b]   = 1'b0;
      read_addr[b] = plane_addr[0];
      for (int p = 0; p < PLANES; p++) begin
        if (reading[p] && (read_beat[p] == BEAT_W'(b))) begin
          read_en[b]   = 1'b1;
          read_addr[b] = plane_addr[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= '0;
      next_beat  <= '0;
      data_valid <= '0;
      attr_load  <= '0;
    end else begin
      data_valid <= reading;
      attr_load  <= start;
      for (int p = 0; p < PLANES; p++) begin
        if (start[p]) begin
          busy[p]      <= 1'b1;
          next_beat[p] <= BEAT_W'(1);
        end else if (busy[p]) begin
          next_beat[p] <= next_beat[p] + 1'b1;
          if (next_beat[p] == LAST_BEAT) begin
            busy[p] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    data_beat <= read_beat;
    for (int p = 0; p < PLANES; p++) begin
      if (start[p]) begin
        cell_addr[p]  <= deq_addr;
        cell_class[p] <= deq_class;
        cell_mcast[p] <= deq_mcast;
        cell_entry[p] <= deq_entry;
        cell_empty[p] <= deq_empty;
      end
      if (attr_load[p]) begin
        cell_attr[p] <= deq_attr;
      end
    end
  end

  // Correction of the word read in the cycle before
  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    assign data_code[p] = read_data[data_beat[p]];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      mcq_secded_dec #(
          .DATA_W(LANE_W)
      ) u_decode (
          .code      (data_code[p][lane*LANE_CODE_W+:LANE_CODE_W]),
          .data      (data_fixed[p][lane*LANE_W+:LANE_W]),
          .single_err(lane_single[p][lane]),
          .double_err(lane_double[p][lane])
      );
    end

    assign cell_done[p] = data_valid[p] && (data_beat[p] == LAST_BEAT);
  end

  // Error flags gathered over the four beats of each read-out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_single     <= '0;
      seen_double     <= '0;
      ecc_corrected   <= 1'b0;
      ecc_uncorrected <= 1'b0;
    end else begin
      ecc_corrected   <= 1'b0;
      ecc_uncorrected <= 1'b0;
      for (int p = 0; p < PLANES; p++) begin
        if (data_valid[p]) begin
          seen_single[p] <= (data_beat[p] != '0 && seen_single[p]) || (lane_single[p] != '0);
          seen_double[p] <= (data_beat[p] != '0 && seen_double[p]) || (lane_double[p] != '0);
        end
        if (cell_done[p] && !cell_empty[p]) begin
          ecc_corrected   <= seen_single[p] || (lane_single[p] != '0);
          ecc_uncorrected <= seen_double[p] || (lane_double[p] != '0);
        end
      end
    end
  end

  // Error location for the log. Each plane keeps the first failing beat of its
  // cell, replaced once by an uncorrectable one, with the code word of its
  // first failing lane. The syndrome is formed from that word in the cycle
  // the error event is shown.
  localparam int unsigned LANE_CHECK_W = LANE_CODE_W - LANE_W - 1;

  logic     [     PLANES-1:0]                  kept_error;
  logic     [     PLANES-1:0]                  kept_double;
  logic     [     PLANES-1:0][ ECC_LANE_W-1:0] kept_lane;
  logic     [     PLANES-1:0][     BEAT_W-1:0] kept_beat;
  ib_addr_t [     PLANES-1:0]                  kept_addr;
  logic     [     PLANES-1:0][LANE_CODE_W-1:0] kept_code;
  logic                                        shown_plane;
  logic     [LANE_CODE_W-1:0]                  shown_code;
  logic     [ LANE_CHECK_W:0]                  shown_syndrome;

  for (genvar p = 0; p < PLANES; p++) begin : g_where
    logic                  beat_error;
    logic                  beat_double;
    logic [ECC_LANE_W-1:0] lane;
    logic                  take;

    assign beat_error = (lane_single[p] != '0) || (lane_double[p] != '0);
    assign beat_double = (lane_double[p] != '0);
    assign take = data_valid[p] && beat_error &&
        (data_beat[p] == '0 || !kept_error[p] || (beat_double && !kept_double[p]));

    always_comb begin
      lane = '0;
      for (int k = LANES - 1; k >= 0; k--) begin
        if (beat_double ? lane_double[p][k] : lane_single[p][k]) begin
          lane = ECC_LANE_W'(k);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        kept_error[p]  <= 1'b0;
        kept_double[p] <= 1'b0;
      end else if (data_valid[p]) begin
        kept_error[p]  <= take || (data_beat[p] != '0 && kept_error[p]);
        kept_double[p] <= take ? beat_double : (data_beat[p] != '0 && kept_double[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        kept_lane[p] <= lane;
        kept_beat[p] <= data_beat[p];
        kept_addr[p] <= cell_addr[p];
        kept_code[p] <= data_code[p][32'(lane)*LANE_CODE_W+:LANE_CODE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_done[0] || cell_done[1]) begin
      shown_plane <= cell_done[1];
    end
  end

  assign shown_code = kept_code[shown_plane];

  for (genvar k = 0; k < LANE_CHECK_W; k++) begin : g_syndrome
    localparam logic [LANE_W-1:0] COVER = LANE_W'(mcq_secded_pkg::cover_mask(LANE_W, k));

    assign shown_syndrome[k] = ^(shown_code[LANE_W-1:0] & COVER) ^ shown_code[LANE_W+k];
  end

  assign shown_syndrome[LANE_CHECK_W] = ^shown_code;
  assign ecc_where = '{
          address: ECC_ADDR_W'(kept_addr[shown_plane]),
          beat: kept_beat[shown_plane],
          lane: kept_lane[shown_plane],
          syndrome: shown_syndrome
      };

  // Read-out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PLANES; p++) begin
      out_beat[p].valid  <= 1'b0;
      out_beat[p].sop    <= data_beat[p] == '0;
      out_beat[p].eop    <= data_beat[p] == LAST_BEAT;
      out_beat[p].tclass <= cell_class[p];
      out_beat[p].mcast  <= cell_mcast[p];
      out_beat[p].poison <= (lane_double[p] != '0) || cell_empty[p];
      out_beat[p].data   <= data_fixed[p];
    end
  end

  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      readout.beat[p]       = out_beat[p];
      readout.beat[p].valid = out_valid[p];
    end
  end

  // Free once bank 3 has been read. The planes finish on different phases.
  assign free_valid = (cell_done[0] && !cell_mcast[0] && !cell_empty[0])
      || (cell_done[1] && !cell_mcast[1] && !cell_empty[1]);
  assign free_addr = cell_done[0] ? cell_addr[0] : cell_addr[1];
  assign free_class = cell_done[0] ? cell_class[0] : cell_class[1];
  assign free_attr = cell_done[0] ? cell_attr[0] : cell_attr[1];
  assign done_valid = (cell_done[0] && cell_mcast[0]) || (cell_done[1] && cell_mcast[1]);
  assign done_entry = cell_done[0] ? cell_entry[0] : cell_entry[1];

endmodule
