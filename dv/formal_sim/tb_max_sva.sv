module tb_max_sva;

  import hfps_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned Width = 2;
  localparam int unsigned Words = 4;
  localparam int unsigned WordBits = 2;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Resets = 8;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // change queue alone
  logic             fifo_flush = 1'b0;
  logic             fifo_push = 1'b0;
  logic [Width-1:0] fifo_data = '0;
  logic             fifo_pop = 1'b0;
  logic             fifo_pick = 1'b0;

  hfps_max_fifo_fv #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush),
      .push_i     (fifo_push),
      .push_data_i(fifo_data),
      .pop_i      (fifo_pop),
      .pick_i     (fifo_pick)
  );

  bind hfps_max_fifo_fv hfps_max_fifo_sva #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (push_i),
      .pop_i      (pop_i),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .empty      (empty),
      .store      (dut.store),
      .stored     (dut.stored_q),
      .bypass     (dut.bypass),
      .fetch      (dut.fetch_q),
      .level_q    (level_q),
      .tracking_q (tracking_q),
      .tracked_q  (tracked_q),
      .ahead_q    (ahead_q),
      .tracked_pop(tracked_pop)
  );

  // one level with its queue and dedup bits
  logic                level_clear = 1'b0;
  logic [WordBits-1:0] ahead_word = '0;
  logic                wr_valid = 1'b0;
  logic [WordBits-1:0] wr_word = '0;
  logic [LaneBits-1:0] wr_lane = '0;
  key_t                wr_key = '0;
  logic                refresh_en = 1'b0;
  logic                rd_valid = 1'b0;
  logic [WordBits-1:0] rd_word = '0;
  logic [WordBits-1:0] level_word = '0;

  hfps_max_level_fv #(
      .WORDS(Words)
  ) u_level (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (level_clear),
      .ahead_word_i(ahead_word),
      .wr_valid_i  (wr_valid),
      .wr_word_i   (wr_word),
      .wr_lane_i   (wr_lane),
      .wr_key_i    (wr_key),
      .refresh_en_i(refresh_en),
      .rd_valid_i  (rd_valid),
      .rd_word_i   (rd_word),
      .word_i      (level_word)
  );

  bind hfps_max_level_fv hfps_max_level_sva #(
      .WORDS(WORDS)
  ) u_sva (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .word    (word),
      .written (written),
      .popped  (popped),
      .queued  (dut.queued_q),
      .copies_q(copies_q),
      .stale_q (stale_q)
  );

  // inputs change on the falling edge, after the state they depend on has settled
  int unsigned push_bias;
  int unsigned write_bias;

  task automatic drive_fifo();
    logic pop;
    logic push;
    int   level;

    level = int'(u_fifo.level_q);
    pop = u_fifo.out_valid && ($urandom_range(0, 99) >= push_bias);
    push = ($urandom_range(0, 99) < push_bias) && (level + 1 - int'(pop) <= int'(Depth));
    fifo_flush <= ($urandom_range(0, 299) == 0);
    fifo_pop   <= pop;
    fifo_push  <= push;
    fifo_data  <= Width'($urandom);
    fifo_pick  <= ($urandom_range(0, 3) == 0);
  endtask

  task automatic drive_level();
    logic write;

    write = u_level.live_q && !u_level.clear_busy && ($urandom_range(0, 99) < write_bias);
    level_clear <= ($urandom_range(0, 499) == 0);
    wr_valid    <= write;
    wr_word     <= ahead_word;
    wr_lane     <= LaneBits'($urandom);
    wr_key      <= key_t'({$urandom, $urandom});
    ahead_word  <= WordBits'($urandom);
    refresh_en  <= ($urandom_range(0, 99) >= write_bias);
    rd_valid    <= u_level.idle && !write && ($urandom_range(0, 19) == 0);
    rd_word     <= WordBits'($urandom);
  endtask

  task automatic reset_all();
    @(negedge clk_i);
    rst_ni      <= 1'b0;
    fifo_flush  <= 1'b0;
    fifo_push   <= 1'b0;
    fifo_pop    <= 1'b0;
    fifo_pick   <= 1'b0;
    fifo_data   <= '0;
    level_clear <= 1'b0;
    wr_valid    <= 1'b0;
    wr_word     <= '0;
    wr_lane     <= '0;
    wr_key      <= '0;
    ahead_word  <= '0;
    refresh_en  <= 1'b0;
    rd_valid    <= 1'b0;
    rd_word     <= '0;
    // the tracked word is chosen afresh while the level is in reset
    level_word  <= WordBits'($urandom);
    repeat (2) @(negedge clk_i);
    rst_ni <= 1'b1;
  endtask

  initial begin
    int unsigned missed;

    for (int unsigned run = 0; run < Resets; run++) begin
      reset_all();
      for (int unsigned cycle = 0; cycle < Cycles / Resets; cycle++) begin
        if (cycle % 400 == 0) begin
          push_bias  = $urandom_range(20, 80);
          write_bias = $urandom_range(10, 90);
        end
        @(negedge clk_i);
        drive_fifo();
        drive_level();
      end
    end

    missed = u_fifo.u_sva.missed() + u_level.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
