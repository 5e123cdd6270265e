module hfps_fifo_fv #(
    parameter int unsigned DEPTH = 3,
    parameter int unsigned WIDTH = 3,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             pick_i
);

  logic                 in_ready;
  logic                 out_valid;
  logic [    WIDTH-1:0] out_data;
  logic [CountBits-1:0] count;

  hfps_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop = out_valid && out_ready_i;

  // entries held, counted at the ports
  logic [CountBits-1:0] level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // one tracked entry, chosen by pick_i as it is pushed
  logic                 tracking_q;
  logic [    WIDTH-1:0] tracked_q;
  logic [CountBits-1:0] ahead_q;
  logic                 tracked_pop;

  assign tracked_pop = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q) begin
      if (push && pick_i) begin
        tracking_q <= 1'b1;
        tracked_q  <= in_data_i;
        ahead_q    <= level_q - CountBits'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // previous cycle
  logic             hold_q;
  logic [WIDTH-1:0] held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_valid && !out_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= out_data;
  end

  a_count :
  assert property (@(posedge clk_i) !rst_ni || count == level_q);
  a_count_range :
  assert property (@(posedge clk_i) !rst_ni || level_q <= CountBits'(DEPTH));
  a_ready :
  assert property (@(posedge clk_i) !rst_ni || in_ready == (level_q != CountBits'(DEPTH)));
  a_valid :
  assert property (@(posedge clk_i) !rst_ni || out_valid == (level_q != '0));
  a_order :
  assert property (@(posedge clk_i) !rst_ni || !tracked_pop || out_data == tracked_q);
  a_tracked_inside :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < level_q);
  a_out_stable :
  assert property (@(posedge clk_i) !rst_ni || !hold_q || (out_valid && out_data == held_data_q));

  c_full :
  cover property (@(posedge clk_i) rst_ni && level_q == CountBits'(DEPTH) && pop);
  c_order :
  cover property (@(posedge clk_i) rst_ni && tracked_pop && level_q == CountBits'(DEPTH));
  c_push_pop :
  cover property (@(posedge clk_i) rst_ni && push && pop);
  c_out_stable :
  cover property (@(posedge clk_i) rst_ni && hold_q);
  c_flush_full :
  cover property (@(posedge clk_i) rst_ni && flush_i && level_q == CountBits'(DEPTH));

endmodule
