/* verilator coverage_off */
module tb_max_fifo;

  localparam int unsigned Watchdog = 5000;

  logic clk;
  logic rst_n;
  logic flush;
  int   cycle;
  int   errors;
  int   push_percent;
  int   pop_percent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // one small queue in flops and one large queue in macros, same stimulus rules
  logic       small_push;
  logic [5:0] small_data;
  logic       small_valid;
  logic       small_pop;
  logic [5:0] small_out;
  logic       small_empty;
  logic       large_push;
  logic [9:0] large_data;
  logic       large_valid;
  logic       large_pop;
  logic [9:0] large_out;
  logic       large_empty;

  hfps_max_fifo #(
      .DEPTH(8),
      .WIDTH(6)
  ) u_small (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .push_i     (small_push),
      .push_data_i(small_data),
      .out_valid_o(small_valid),
      .pop_i      (small_pop),
      .out_data_o (small_out),
      .empty_o    (small_empty)
  );

  hfps_max_fifo #(
      .DEPTH(1024),
      .WIDTH(10)
  ) u_large (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .push_i     (large_push),
      .push_data_i(large_data),
      .out_valid_o(large_valid),
      .pop_i      (large_pop),
      .out_data_o (large_out),
      .empty_o    (large_empty)
  );

  int small_model [$];
  int large_model [$];
  int small_moved;
  int large_moved;
  int starved;

  // the model takes pushes and pops at the clock edge
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (small_pop) begin
        if (small_model.size() == 0 || !small_valid) begin
          $error("small queue popped while empty");
          errors++;
        end else if (int'(small_out) != small_model.pop_front()) begin
          $error("small queue gave %0d out of order", small_out);
          errors++;
        end
        small_moved++;
      end
      if (large_pop) begin
        if (large_model.size() == 0 || !large_valid) begin
          $error("large queue popped while empty");
          errors++;
        end else if (int'(large_out) != large_model.pop_front()) begin
          $error("large queue gave %0d out of order", large_out);
          errors++;
        end
        large_moved++;
      end
      if (small_push) begin
        small_model.push_back(int'(small_data));
      end
      if (large_push) begin
        large_model.push_back(int'(large_data));
      end
    end else if (flush) begin
      small_model.delete();
      large_model.delete();
    end
  end

  // empty must agree with the model one cycle after the last change, and a
  // backlog must keep the head filled while every cycle pops
  always @(negedge clk) begin
    if (rst_n && !flush) begin
      if (pop_percent == 100 && large_model.size() > 2 && !large_valid) begin
        starved++;
      end
      if (small_empty != (small_model.size() == 0)) begin
        $error("small queue empty %0b with %0d stored", small_empty, small_model.size());
        errors++;
      end
      if (large_empty != (large_model.size() == 0)) begin
        $error("large queue empty %0b with %0d stored", large_empty, large_model.size());
        errors++;
      end
    end
  end

  // drive at the falling edge, pushes only while the queue is below its depth
  task automatic step();
    small_push = ($urandom_range(99) < push_percent) && small_model.size() < 8 - 1;
    small_data = 6'($urandom());
    large_push = ($urandom_range(99) < push_percent) && large_model.size() < 1024 - 1;
    large_data = 10'($urandom());
    #1;
    small_pop = small_valid && ($urandom_range(99) < pop_percent);
    large_pop = large_valid && ($urandom_range(99) < pop_percent);
    @(negedge clk);
  endtask

  initial begin
    // a real falling edge, so the asynchronous reset acts from any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    flush = 1'b0;
    cycle = 0;
    errors = 0;
    small_moved = 0;
    large_moved = 0;
    starved = 0;
    small_push = 1'b0;
    large_push = 1'b0;
    small_pop = 1'b0;
    large_pop = 1'b0;
    small_data = '0;
    large_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // phases of filling, draining and streaming through
    for (int phase = 0; phase < 24; phase++) begin
      case (phase % 4)
        0: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        1: begin
          push_percent = 50;
          pop_percent  = 50;
        end
        2: begin
          push_percent = 20;
          pop_percent  = 90;
        end
        default: begin
          push_percent = 100;
          pop_percent  = 100;
        end
      endcase
      repeat (300) step();
      if (phase == 11) begin
        small_push = 1'b0;
        large_push = 1'b0;
        small_pop = 1'b0;
        large_pop = 1'b0;
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        @(negedge clk);
      end
    end

    // drain
    push_percent = 0;
    pop_percent  = 100;
    for (int n = 0; n < 2000 && (small_model.size() != 0 || large_model.size() != 0); n++) begin
      step();
    end
    small_pop = 1'b0;
    large_pop = 1'b0;
    repeat (3) @(negedge clk);
    if (small_model.size() != 0 || large_model.size() != 0 || !small_empty || !large_empty) begin
      $error("queues did not drain");
      errors++;
    end
    if (starved != 0) begin
      $error("head empty in %0d cycles of a backlog", starved);
      errors++;
    end
    if (errors == 0 && small_moved > 1000 && large_moved > 1000) begin
      $display("small moved %0d, large moved %0d", small_moved, large_moved);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(10 * Watchdog * 10);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
/* verilator coverage_on */
