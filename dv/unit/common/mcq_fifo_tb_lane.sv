// One FIFO under random push and pop, checked against a queue model
module mcq_fifo_tb_lane
  import mcq_unit_random_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic            clk,
    input  logic            rst_n,
    input  longint unsigned seed,
    input  logic            running,
    output int unsigned     errors,
    output int unsigned     pops,
    output int unsigned     full_cycles
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                          push;
  logic            [  WIDTH-1:0] push_data;
  logic                          pop;
  logic            [  WIDTH-1:0] pop_data;
  logic                          empty;
  logic                          full;
  logic            [COUNT_W-1:0] count;

  logic            [  WIDTH-1:0] model        [$];
  longint unsigned               random_state;
  longint unsigned               draw;
  int unsigned                   push_weight;
  int unsigned                   pop_weight;
  int unsigned                   cycle;

  mcq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  task automatic report(string what);
    if (errors < 20) begin
      $display("ERROR depth %0d cycle %0d: %s", DEPTH, cycle, what);
    end
    errors++;
  endtask

  initial begin
    errors = 0;
    pops = 0;
    full_cycles = 0;
    cycle = 0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    random_state = seed ^ longint'(DEPTH);
    wait (running);

    while (running) begin
      @(posedge clk);

      // Model update on the edge the DUT samples
      if (!rst_n) begin
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(push_data);
        end
      end
      cycle++;
      #1;

      // Phases of filling, draining and balanced traffic
      if (cycle % 200 == 0) begin
        draw = next_random(random_state);
        push_weight = 1 + 32'(draw[2:0]);
        pop_weight = 1 + 32'(draw[5:3]);
      end
      draw = next_random(random_state);
      push = rst_n && (model.size() < DEPTH) && (32'(draw[2:0]) < push_weight);
      pop = rst_n && (model.size() > 0) && (32'(draw[5:3]) < pop_weight);
      push_data = WIDTH'(draw[63:8]);

      // Outputs against the model
      #1;
      if (32'(count) != model.size()) begin
        report($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (empty != (model.size() == 0) || full != (model.size() == DEPTH)) begin
        report($sformatf("empty %b full %b with %0d words", empty, full, model.size()));
      end
      if (full) begin
        full_cycles++;
      end
      if (model.size() > 0 && pop_data != model[0]) begin
        report($sformatf("pop_data %h, model %h", pop_data, model[0]));
      end
    end
  end

endmodule
