module tb_topk_sva;

  localparam int unsigned Cycles = 40000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  // the small chain of the proof and the full 64-cell chain with 49-bit keys
  logic       small_flush = 1'b0;
  logic       small_valid = 1'b0;
  logic [2:0] small_key = '0;
  logic       small_shift = 1'b0;
  logic [3:0] small_select = '0;
  logic [2:0] small_value = '0;

  logic        full_flush = 1'b0;
  logic        full_valid = 1'b0;
  logic [48:0] full_key = '0;
  logic        full_shift = 1'b0;
  logic [63:0] full_select = '0;
  logic [48:0] full_value = '0;

  hfps_topk_chain_fv #(
      .CELLS   (4),
      .KEY_BITS(3)
  ) u_small (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (small_flush),
      .in_valid_i  (small_valid),
      .in_key_i    (small_key),
      .shift_i     (small_shift),
      .kth_select_i(small_select),
      .value_i     (small_value)
  );

  hfps_topk_chain_fv #(
      .CELLS   (64),
      .KEY_BITS(49)
  ) u_full (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (full_flush),
      .in_valid_i  (full_valid),
      .in_key_i    (full_key),
      .shift_i     (full_shift),
      .kth_select_i(full_select),
      .value_i     (full_value)
  );

  bind hfps_topk_chain_fv hfps_topk_chain_sva #(
      .CELLS   (CELLS),
      .KEY_BITS(KEY_BITS)
  ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .shift_i    (shift_i),
      .in_valid_i (in_valid_i),
      .in_key_i   (in_key_q),
      .moving     (moving),
      .value      (value),
      .held_valid (dut.held_valid_q),
      .pass_valid (dut.pass_valid_q),
      .held_key   (held_key),
      .pass_key   (pass_key),
      .balance_q  (balance_q),
      .held_copies(held_copies),
      .dropped    (dropped),
      .dropped_q  (dropped_q),
      .shifted    (shifted)
  );

  // a query inserts candidates, lets the chain settle, then shifts rows out
  typedef enum logic [1:0] {
    Insert,
    Settle,
    Emit
  } phase_e;

  phase_e      small_phase = Insert;
  phase_e      full_phase = Insert;
  int unsigned small_left;
  int unsigned full_left;
  logic [48:0] full_pool [8];

  // keys come from a small pool now and then, so duplicates and ties occur
  function automatic logic [48:0] full_pick();
    if ($urandom_range(0, 3) == 0) begin
      return full_pool[$urandom_range(0, 7)];
    end
    return {$urandom, $urandom};
  endfunction

  task automatic drive_small();
    logic shift;
    shift = 1'b0;
    case (small_phase)
      Insert: begin
        if (small_left == 0) begin
          small_phase = Settle;
        end else begin
          small_left--;
        end
      end
      Settle: begin
        if (!u_small.moving) begin
          small_phase = Emit;
          small_left = $urandom_range(0, 5);
        end
      end
      default: begin
        if (small_left == 0) begin
          small_phase = Insert;
          small_left = $urandom_range(1, 20);
        end else begin
          small_left--;
          shift = ($urandom_range(0, 1) == 0);
        end
      end
    endcase
    small_flush  <= ($urandom_range(0, 199) == 0);
    small_valid  <= (small_phase == Insert) && ($urandom_range(0, 3) != 0);
    small_key    <= 3'($urandom);
    small_shift  <= shift;
    small_select <= 4'(1 << $urandom_range(0, 3));
  endtask

  task automatic drive_full();
    logic shift;
    shift = 1'b0;
    case (full_phase)
      Insert: begin
        if (full_left == 0) begin
          full_phase = Settle;
        end else begin
          full_left--;
        end
      end
      Settle: begin
        if (!u_full.moving) begin
          full_phase = Emit;
          full_left = $urandom_range(0, 70);
        end
      end
      default: begin
        if (full_left == 0) begin
          full_phase = Insert;
          full_left = $urandom_range(1, 150);
        end else begin
          full_left--;
          shift = ($urandom_range(0, 3) != 0);
        end
      end
    endcase
    full_flush  <= ($urandom_range(0, 999) == 0);
    full_valid  <= (full_phase == Insert) && ($urandom_range(0, 3) != 0);
    full_key    <= full_pick();
    full_shift  <= shift;
    full_select <= 64'(1) << $urandom_range(0, 63);
  endtask

  task automatic reset_all();
    @(negedge clk_i);
    rst_ni      <= 1'b0;
    small_valid <= 1'b0;
    small_shift <= 1'b0;
    small_flush <= 1'b0;
    full_valid  <= 1'b0;
    full_shift  <= 1'b0;
    full_flush  <= 1'b0;
    // the counted key is chosen afresh while the chains are in reset
    small_value <= 3'($urandom);
    full_value  <= full_pool[$urandom_range(0, 7)];
    small_phase = Insert;
    full_phase = Insert;
    small_left = 10;
    full_left = 100;
    repeat (2) @(negedge clk_i);
    rst_ni <= 1'b1;
  endtask

  initial begin
    int unsigned missed;

    for (int i = 0; i < 8; i++) begin
      full_pool[i] = {$urandom, $urandom};
    end
    for (int unsigned run = 0; run < 8; run++) begin
      reset_all();
      for (int unsigned cycle = 0; cycle < Cycles / 8; cycle++) begin
        @(negedge clk_i);
        drive_small();
        drive_full();
      end
    end

    missed = u_small.u_sva.missed() + u_full.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
