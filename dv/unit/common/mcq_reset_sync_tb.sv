// Reset path bench: a synchronizer and a reset register behind it, driven by
// random input pulses and checked against delay-line models
module mcq_reset_sync_tb;

  import mcq_pkg::*;
  import mcq_unit_random_pkg::*;

  localparam int unsigned CYCLES = 20_000;
  localparam int unsigned PATH_STAGES = RESET_SYNC_STAGES + RESET_DIST_STAGES;

  logic clk;
  logic rst_in_n;
  logic sync_rst_n;
  logic leaf_rst_n;
  logic [PATH_STAGES-1:0] delay_line;
  longint unsigned random_state;
  longint unsigned draw;
  int unsigned errors;
  int unsigned edges;
  logic previous_leaf_n;

  mcq_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(sync_rst_n)
  );

  mcq_reset_leaf u_reset_leaf (
      .clk      (clk),
      .rst_in_n (sync_rst_n),
      .rst_out_n(leaf_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    string seed_name;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "reset_sync_default";
    random_state = seed_from_name(seed_name);
    $display("seed %s", seed_name);
    errors = 0;
    edges = 0;
    rst_in_n = 1'b0;

    // Fill the flops before the model is trusted
    repeat (PATH_STAGES) @(posedge clk);
    delay_line = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      #1;
      draw = next_random(random_state);
      if (draw[3:0] == '0) begin
        rst_in_n = !rst_in_n;
      end
      @(posedge clk);
      delay_line = PATH_STAGES'({delay_line, rst_in_n});
      #1;
      if (sync_rst_n !== delay_line[RESET_SYNC_STAGES-1]) begin
        if (errors < 20) begin
          $display("ERROR cycle %0d: synchronizer output %b, expected %b", cycle, sync_rst_n,
                   delay_line[RESET_SYNC_STAGES-1]);
        end
        errors++;
      end
      if (leaf_rst_n !== delay_line[PATH_STAGES-1]) begin
        if (errors < 20) begin
          $display("ERROR cycle %0d: reset register output %b, expected %b", cycle, leaf_rst_n,
                   delay_line[PATH_STAGES-1]);
        end
        errors++;
      end
      if (cycle > 0 && leaf_rst_n != previous_leaf_n) begin
        edges++;
      end
      previous_leaf_n = leaf_rst_n;
    end

    $display("%0d output edges", edges);
    if (errors != 0 || edges < CYCLES / 40) begin
      $display("FAIL common_reset_sync");
      $fatal(1);
    end
    $display("PASS common_reset_sync");
    $finish;
  end

endmodule
