// Two crossbar planes. Each issued matching's source per output is delayed
// until the input buffers present beat 0, then held for the four beats of the
// transfer while a registered 32-to-1 multiplexer per output and plane passes
// the selected read-out through. Outputs without a match on a plane see
// invalid beats, and several outputs may select one input.
module mcq_crossbar
  import mcq_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          mcq_issue_if.sink issue,
          mcq_beat_if.dst   readout[NUM_PORTS],
          mcq_beat_if.src   xbar   [NUM_PORTS]
);

  localparam int unsigned PLANES = 2;
  localparam int unsigned SELECT_STAGES = IB_RD_LAT - 1;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  if (IB_RD_LAT < 2) begin : g_latency_check
    $error("mcq_crossbar needs IB_RD_LAT of at least 2");
  end

  xbar_beat_t [NUM_PORTS-1:0][PLANES-1:0] readout_beat;
  xbar_beat_t [NUM_PORTS-1:0][PLANES-1:0] out_beat;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign readout_beat[i] = readout[i].beat;
    assign xbar[i].beat    = out_beat[i];
  end

  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    logic                                          issue_hit;
    logic       [SELECT_STAGES-1:0]                stage_live;
    port_mask_t [SELECT_STAGES-1:0]                stage_valid;
    port_t      [SELECT_STAGES-1:0][NUM_PORTS-1:0] stage_src;
    port_mask_t                                    hold_valid;
    port_t      [    NUM_PORTS-1:0]                hold_src;
    logic       [       BEAT_W-1:0]                hold_beat;
    xbar_beat_t [    NUM_PORTS-1:0]                plane_beat;

    assign issue_hit = issue.valid && issue.plane == 1'(p);

    // Select delay line
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_live  <= '0;
        stage_valid <= '0;
      end else begin
        stage_live[0] <= issue_hit;
        for (int j = 0; j < NUM_PORTS; j++) begin
          stage_valid[0][j] <= issue_hit && issue.by_output[j].valid;
        end
        for (int k = 1; k < SELECT_STAGES; k++) begin
          stage_live[k]  <= stage_live[k-1];
          stage_valid[k] <= stage_valid[k-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (issue_hit) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          stage_src[0][j] <= issue.by_output[j].src;
        end
      end
      for (int k = 1; k < SELECT_STAGES; k++) begin
        stage_src[k] <= stage_src[k-1];
      end
    end

    // Transfer hold
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_valid <= '0;
        hold_beat  <= LAST_BEAT;
      end else if (stage_live[SELECT_STAGES-1]) begin
        hold_valid <= stage_valid[SELECT_STAGES-1];
        hold_beat  <= '0;
      end else if (hold_beat == LAST_BEAT) begin
        hold_valid <= '0;
      end else begin
        hold_beat <= hold_beat + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_live[SELECT_STAGES-1]) begin
        hold_src <= stage_src[SELECT_STAGES-1];
      end
    end

    // Output multiplexers
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign plane_beat[i] = readout_beat[i][p];
    end

    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      mcq_crossbar_mux u_mux (
          .clk         (clk),
          .rst_n       (rst_n),
          .hold_valid  (hold_valid[j]),
          .hold_src    (hold_src[j]),
          .readout_beat(plane_beat),
          .out_beat    (out_beat[j][p])
      );
    end
  end

endmodule
