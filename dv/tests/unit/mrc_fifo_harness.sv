// Random traffic and a queue model around one mrc_fifo.
`timescale 1ns / 1ps
module mrc_fifo_harness #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic active
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model_queue[$];
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned errors;

  mrc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    push_percent = 50;
    pop_percent = 50;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    errors = 0;
  end

  // STIMULUS
  // The rates change every 200 cycles so that the FIFO spends time both full
  // and empty.
  always @(posedge clk) begin
    if (active && ($urandom % 200) == 0) begin
      push_percent <= 10 + $urandom % 81;
      pop_percent  <= 10 + $urandom % 81;
    end
    push_valid <= active && ($urandom % 100) < push_percent;
    push_data  <= random_word();
    pop_ready  <= active && ($urandom % 100) < pop_percent;
  end

  // CHECK AGAINST THE MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_queue.delete();
    end else begin
      if (count !== COUNT_W'(model_queue.size())) begin
        $error("fifo %0dx%0d: count %0d, model holds %0d", DEPTH, WIDTH, count, model_queue.size());
        errors++;
      end
      if (pop_valid !== (model_queue.size() != 0)) begin
        $error("fifo %0dx%0d: pop_valid %b with %0d entries", DEPTH, WIDTH, pop_valid,
               model_queue.size());
        errors++;
      end
      if (push_ready !== (model_queue.size() < DEPTH)) begin
        $error("fifo %0dx%0d: push_ready %b with %0d entries", DEPTH, WIDTH, push_ready,
               model_queue.size());
        errors++;
      end
      if (model_queue.size() == DEPTH) begin
        full_cycles++;
      end
      if (pop_valid === 1'b1 && pop_ready === 1'b1 && model_queue.size() != 0) begin
        if (pop_data !== model_queue[0]) begin
          $error("fifo %0dx%0d: popped %h, expected %h", DEPTH, WIDTH, pop_data, model_queue[0]);
          errors++;
        end
        void'(model_queue.pop_front());
        pops++;
      end
      if (push_valid === 1'b1 && push_ready === 1'b1) begin
        model_queue.push_back(push_data);
        pushes++;
      end
    end
  end

  // IMMEDIATE RESET
  // Reset is asynchronous, so the outputs must be empty while it is held.
  always @(negedge rst_n) begin
    #1;
    if (count !== '0 || pop_valid !== 1'b0 || push_ready !== 1'b1) begin
      $error("fifo %0dx%0d: not empty in reset (count %0d)", DEPTH, WIDTH, count);
      errors++;
    end
  end

endmodule
