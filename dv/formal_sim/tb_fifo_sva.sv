module tb_fifo_sva;

  localparam int unsigned Width = 3;
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // both sizes get the same kind of random traffic
  logic [1:0]            flush;
  logic [1:0]            in_valid;
  logic [1:0][Width-1:0] in_data;
  logic [1:0]            out_ready;
  logic [1:0]            pick;

  hfps_fifo_fv #(
      .DEPTH(3),
      .WIDTH(Width)
  ) u_depth3 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush[0]),
      .in_valid_i (in_valid[0]),
      .in_data_i  (in_data[0]),
      .out_ready_i(out_ready[0]),
      .pick_i     (pick[0])
  );

  hfps_fifo_fv #(
      .DEPTH(4),
      .WIDTH(Width)
  ) u_depth4 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush[1]),
      .in_valid_i (in_valid[1]),
      .in_data_i  (in_data[1]),
      .out_ready_i(out_ready[1]),
      .pick_i     (pick[1])
  );

  bind hfps_fifo_fv hfps_fifo_sva #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .out_ready_i(out_ready_i),
      .in_ready   (in_ready),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .count      (count),
      .push       (push),
      .pop        (pop),
      .level_q    (level_q),
      .tracking_q (tracking_q),
      .tracked_q  (tracked_q),
      .ahead_q    (ahead_q),
      .tracked_pop(tracked_pop)
  );

  // phases lean towards a full or an empty queue
  int unsigned fill_bias;

  task automatic drive();
    for (int i = 0; i < 2; i++) begin
      flush[i]     <= ($urandom_range(0, 199) == 0);
      in_valid[i]  <= ($urandom_range(0, 99) < fill_bias);
      in_data[i]   <= Width'($urandom);
      out_ready[i] <= ($urandom_range(0, 99) >= fill_bias);
      pick[i]      <= ($urandom_range(0, 3) == 0);
    end
  endtask

  initial begin
    int unsigned missed;

    flush = '0;
    in_valid = '0;
    in_data = '0;
    out_ready = '0;
    pick = '0;
    fill_bias = 50;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 500 == 0) begin
        fill_bias = $urandom_range(20, 80);
      end
      // a reset in the middle of traffic
      if (cycle == Cycles / 2) begin
        rst_ni <= 1'b0;
        @(posedge clk_i);
        rst_ni <= 1'b1;
      end
      drive();
      @(posedge clk_i);
    end

    missed = u_depth3.u_sva.missed() + u_depth4.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
