// Read-out path of the output queue. Each beat is decoded in the cycle after
// its bank read and held until all four are checked, because an uncorrectable
// error in beat 3 must poison the cell before beat 0 leaves. The four beats
// then go out back to back from registers.
module mcq_output_queue_readout
  import mcq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic   [ BEATS-1:0][BEAT_CODE_W-1:0] bank_rdata,
    input  logic   [ BEATS-1:0]                  decode_valid,
    input  class_t                               cell_class,
    input  oq_addr_t                             decode_addr,
    output logic                                 beat_valid,
    output logic                                 beat_sop,
    output logic                                 beat_eop,
    output logic   [DATA_W-1:0]                  beat_data,
    output class_t                               beat_class,
    output logic                                 cell_poison,
    output logic                                 ecc_corrected,
    output logic                                 ecc_uncorrected,
    output ecc_where_t                           ecc_where
);

  localparam int unsigned LAST = BEATS - 1;
  localparam int unsigned LANE_CHECK_W = LANE_CODE_W - LANE_W - 1;

  logic [BEAT_CODE_W-1:0] read_code;
  logic [DATA_W-1:0] decoded;
  logic [LANES-1:0] lane_single;
  logic [LANES-1:0] lane_double;
  logic decoding;
  logic beat_bad;
  logic [BEATS-1:0][DATA_W-1:0] hold;
  logic [LAST-1:0] hold_bad;
  logic cell_bad;
  logic [BEATS-1:0] present;
  logic [LAST:1] present_later;

  // Error location
  logic [ECC_LANE_W-1:0] error_lane;
  logic [BEAT_W-1:0] decode_beat;
  logic kept_single;
  logic kept_double;
  logic [LANE_CODE_W-1:0] kept_code;
  logic [ECC_LANE_W-1:0] kept_lane;
  logic [BEAT_W-1:0] kept_beat;
  oq_addr_t kept_addr;
  logic [LANE_CHECK_W:0] kept_syndrome;

  // Bank of the beat being decoded
  always_comb begin
    read_code = '0;
    for (int k = 0; k < BEATS; k++) begin
      if (decode_valid[k]) begin
        read_code = bank_rdata[k];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mcq_secded_dec #(
        .DATA_W(LANE_W)
    ) u_decode (
        .code      (read_code[lane*LANE_CODE_W+:LANE_CODE_W]),
        .data      (decoded[lane*LANE_W+:LANE_W]),
        .single_err(lane_single[lane]),
        .double_err(lane_double[lane])
    );
  end

  assign decoding = (decode_valid != '0);
  assign beat_bad = decoding && (lane_double != '0);

  // Hold
  always_ff @(posedge clk) begin
    for (int k = 0; k < BEATS; k++) begin
      if (decode_valid[k]) begin
        hold[k] <= decoded;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_bad <= '0;
    end else begin
      for (int k = 0; k < LAST; k++) begin
        if (decode_valid[k]) begin
          hold_bad[k] <= beat_bad;
        end
      end
    end
  end

  assign cell_bad = (hold_bad != '0) || beat_bad;

  // Presentation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_later <= '0;
    end else begin
      present_later <= {present_later[LAST-1:1], decode_valid[LAST]};
    end
  end

  assign present = {present_later, decode_valid[LAST]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid  <= 1'b0;
      beat_sop    <= 1'b0;
      beat_eop    <= 1'b0;
      cell_poison <= 1'b0;
      beat_class  <= '0;
    end else begin
      beat_valid  <= (present != '0);
      beat_sop    <= present[0];
      beat_eop    <= present[LAST];
      cell_poison <= present[0] && cell_bad;
      if (present[0]) begin
        beat_class <= cell_class;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BEATS; k++) begin
      if (present[k]) begin
        beat_data <= hold[k];
      end
    end
  end

  // Error location. We keep the code word of the first uncorrectable lane, or
  // else of the first corrected one, and form its syndrome in the next cycle
  // rather than lengthen the decode path.
  always_comb begin
    error_lane  = '0;
    decode_beat = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if ((lane_double != '0) ? lane_double[lane] : lane_single[lane]) begin
        error_lane = ECC_LANE_W'(lane);
      end
    end
    for (int k = 0; k < BEATS; k++) begin
      if (decode_valid[k]) begin
        decode_beat = BEAT_W'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_single <= 1'b0;
      kept_double <= 1'b0;
    end else begin
      kept_single <= decoding && (lane_single != '0);
      kept_double <= beat_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (decoding) begin
      kept_code <= read_code[32'(error_lane)*LANE_CODE_W+:LANE_CODE_W];
      kept_lane <= error_lane;
      kept_beat <= decode_beat;
      kept_addr <= decode_addr;
    end
  end

  for (genvar k = 0; k < LANE_CHECK_W; k++) begin : g_syndrome
    localparam logic [LANE_W-1:0] COVER = LANE_W'(mcq_secded_pkg::cover_mask(LANE_W, k));

    assign kept_syndrome[k] = ^(kept_code[LANE_W-1:0] & COVER) ^ kept_code[LANE_W+k];
  end

  assign kept_syndrome[LANE_CHECK_W] = ^kept_code;

  // Error events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected   <= 1'b0;
      ecc_uncorrected <= 1'b0;
      ecc_where       <= '0;
    end else begin
      ecc_corrected   <= kept_single;
      ecc_uncorrected <= kept_double;
      ecc_where       <= '0;
      if (kept_single || kept_double) begin
        ecc_where <= '{
            address: ECC_ADDR_W'(kept_addr),
            beat: kept_beat,
            lane: kept_lane,
            syndrome: kept_syndrome
        };
      end
    end
  end

endmodule
