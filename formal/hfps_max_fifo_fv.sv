module hfps_max_fifo_fv #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 2,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic [WIDTH-1:0] push_data_i,
    input logic             pop_i,
    input logic             pick_i
);

  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             empty;

  hfps_max_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .out_valid_o(out_valid),
      .pop_i      (pop_i),
      .out_data_o (out_data),
      .empty_o    (empty)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // entries held, counted at the ports
  logic [CountBits-1:0] level_q;
  logic [CountBits:0]   level_next;

  assign level_next = (CountBits + 1)'(level_q) + (CountBits + 1)'(push_i)
                    - (CountBits + 1)'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else begin
      level_q <= CountBits'(level_next);
    end
  end

  // the change queue holds each word at most once, so it never holds more than DEPTH
  m_pop_valid :
  assume property (@(posedge clk_i) !rst_ni || !pop_i || out_valid);
  m_capacity :
  assume property (@(posedge clk_i) !rst_ni || flush_i || level_next <= (CountBits + 1)'(DEPTH));

  // one tracked entry, chosen by pick_i as it is pushed
  logic                 tracking_q;
  logic [    WIDTH-1:0] tracked_q;
  logic [CountBits-1:0] ahead_q;
  logic                 tracked_pop;

  assign tracked_pop = tracking_q && pop_i && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q) begin
      if (push_i && pick_i) begin
        tracking_q <= 1'b1;
        tracked_q  <= push_data_i;
        ahead_q    <= level_q - CountBits'(pop_i);
      end
    end else if (pop_i) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // cycles an entry has waited for the head
  logic [1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (flush_i || out_valid || level_q == '0) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // previous cycle
  logic             hold_q;
  logic [WIDTH-1:0] held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_valid && !pop_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= out_data;
  end

  a_no_overflow :
  assert property (@(posedge clk_i) !rst_ni || flush_i || !dut.store
      || dut.stored_q < CountBits'(DEPTH));
  a_empty :
  assert property (@(posedge clk_i) !rst_ni || empty == (level_q == '0));
  a_valid :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || level_q != '0);
  a_order :
  assert property (@(posedge clk_i) !rst_ni || !tracked_pop || out_data == tracked_q);
  a_tracked_inside :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < level_q);
  a_head_latency :
  assert property (@(posedge clk_i) !rst_ni || wait_q <= 2'd1);
  a_out_stable :
  assert property (@(posedge clk_i) !rst_ni || !hold_q || (out_valid && out_data == held_data_q));

  c_full :
  cover property (@(posedge clk_i) rst_ni && level_q == CountBits'(DEPTH) && pop_i && push_i);
  c_order :
  cover property (@(posedge clk_i) rst_ni && tracked_pop && dut.stored_q != '0);
  c_bypass :
  cover property (@(posedge clk_i) rst_ni && dut.bypass && pop_i);
  c_wait :
  cover property (@(posedge clk_i) rst_ni && wait_q == 2'd1);
  c_out_stable :
  cover property (@(posedge clk_i) rst_ni && hold_q && dut.fetch_q);

endmodule
