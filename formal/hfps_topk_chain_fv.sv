module hfps_topk_chain_fv #(
    parameter int unsigned CELLS = 4,
    parameter int unsigned KEY_BITS = 3,
    parameter int unsigned CHUNK_BITS = 7,
    localparam int unsigned CountBits = $clog2(2 * CELLS + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_i,
    input logic                in_valid_i,
    input logic [KEY_BITS-1:0] in_key_i,
    input logic                shift_i,
    input logic [   CELLS-1:0] kth_select_i,
    input logic [KEY_BITS-1:0] value_i
);

  typedef logic [KEY_BITS-1:0] key_t;

  logic head_valid;
  key_t head_key;
  logic kth_valid;
  key_t kth_key;
  logic moving;

  // the chain takes each key a cycle ahead of its valid, so any key chosen a cycle earlier enters
  key_t in_key_q;

  always_ff @(posedge clk_i) begin
    in_key_q <= in_key_i;
  end

  hfps_topk_chain #(
      .CELLS     (CELLS),
      .KEY_BITS  (KEY_BITS),
      .CHUNK_BITS(CHUNK_BITS)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .in_valid_i  (in_valid_i),
      .in_key_i    (in_key_q),
      .next_key_i  (in_key_i),
      .shift_i     (shift_i),
      .kth_select_i(kth_select_i),
      .head_valid_o(head_valid),
      .head_key_o  (head_key),
      .kth_valid_o (kth_valid),
      .kth_key_o   (kth_key),
      .moving_o    (moving)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // the selector shifts only a settled chain
  m_shift_idle :
  assume property (@(posedge clk_i) !rst_ni || !shift_i || flush_i || (!in_valid_i && !moving));

  // one key value, any value, chosen in reset and held
  key_t value;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      value <= value_i;
    end
  end

  // cell contents
  key_t [CELLS-1:0] held_key;
  key_t [CELLS-1:0] pass_key;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      held_key[i] = dut.held_key_q[i];
      pass_key[i] = dut.pass_key_q[i];
    end
  end

  // copies of the value inside the chain, counted at its ends
  logic                 entered;
  logic                 dropped;
  logic                 shifted;
  logic [CountBits-1:0] balance_q;
  logic [CountBits-1:0] held_copies;

  assign entered = in_valid_i && in_key_q == value;
  assign dropped = dut.pass_valid_q[CELLS-1] && pass_key[CELLS-1] == value;
  assign shifted = shift_i && dut.held_valid_q[0] && held_key[0] == value;

  always_comb begin
    held_copies = '0;
    for (int i = 0; i < CELLS; i++) begin
      held_copies = held_copies + CountBits'(dut.held_valid_q[i] && held_key[i] == value)
                  + CountBits'(dut.pass_valid_q[i] && pass_key[i] == value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (flush_i) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_q + CountBits'(entered) - CountBits'(dropped) - CountBits'(shifted);
    end
  end

  // the value has left by the tail since the last flush or shift
  logic dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else if (flush_i || shift_i) begin
      dropped_q <= 1'b0;
    end else if (dropped) begin
      dropped_q <= 1'b1;
    end
  end

  // previous cycle
  logic             settled_q;
  logic [CELLS-1:0] past_valid_q;
  key_t [CELLS-1:0] past_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= !flush_i && !shift_i;
    end
  end

  always_ff @(posedge clk_i) begin
    past_valid_q <= dut.held_valid_q;
    past_key_q   <= held_key;
  end

  a_conserved :
  assert property (@(posedge clk_i) !rst_ni || balance_q == held_copies);

  a_prefix :
  assert property (@(posedge clk_i) !rst_ni
      || (dut.held_valid_q[CELLS-1:1] & ~dut.held_valid_q[CELLS-2:0]) == '0);

  for (genvar i = 0; i < CELLS; i++) begin : g_cell
    if (i < CELLS - 1) begin : g_next
      a_sorted :
      assert property (@(posedge clk_i) !rst_ni || !dut.held_valid_q[i+1]
          || held_key[i] <= held_key[i+1]);
    end

    a_pass_behind :
    assert property (@(posedge clk_i) !rst_ni || !dut.pass_valid_q[i]
        || (dut.held_valid_q[i] && held_key[i] <= pass_key[i]));
    a_held_falls :
    assert property (@(posedge clk_i) !rst_ni || !settled_q || !past_valid_q[i]
        || (dut.held_valid_q[i] && held_key[i] <= past_key_q[i]));
    a_drop_bound :
    assert property (@(posedge clk_i) !rst_ni || !dropped_q
        || (dut.held_valid_q[i] && held_key[i] <= value));
  end

  a_moving :
  assert property (@(posedge clk_i) !rst_ni || moving == (dut.pass_valid_q[CELLS-2:0] != '0));

  c_drop :
  cover property (@(posedge clk_i) rst_ni && dropped && held_key[CELLS-1] == pass_key[CELLS-1]);
  c_duplicates :
  cover property (@(posedge clk_i) rst_ni && balance_q == CountBits'(CELLS) && !moving);
  c_dropped_full :
  cover property (@(posedge clk_i) rst_ni && dropped_q && in_valid_i && in_key_q < head_key);
  c_shift :
  cover property (@(posedge clk_i) rst_ni && shifted && dut.held_valid_q[CELLS-1]);
  c_falls :
  cover property (@(posedge clk_i) rst_ni && settled_q && past_valid_q[CELLS-1]
      && held_key[CELLS-1] < past_key_q[CELLS-1]);

endmodule
