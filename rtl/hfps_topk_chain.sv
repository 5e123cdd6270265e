// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_topk_chain #(
    parameter int unsigned CELLS = 64,
    parameter int unsigned KEY_BITS = 49,
    parameter int unsigned CHUNK_BITS = 7
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    input  logic                in_valid_i,
    input  logic [KEY_BITS-1:0] in_key_i,
    input  logic [KEY_BITS-1:0] next_key_i,
    input  logic                shift_i,
    input  logic [   CELLS-1:0] kth_select_i,
    output logic                head_valid_o,
    output logic [KEY_BITS-1:0] head_key_o,
    output logic                kth_valid_o,
    output logic [KEY_BITS-1:0] kth_key_o,
    output logic                moving_o
);

  logic [CELLS-1:0] held_valid_q;
  logic [KEY_BITS-1:0] held_key_q[CELLS];
  localparam int unsigned Chunks = (KEY_BITS + CHUNK_BITS - 1) / CHUNK_BITS;

  logic [CELLS-1:0] pass_valid_q;
  logic [KEY_BITS-1:0] pass_key_q[CELLS];

  logic [CELLS-1:0] arrive_valid;
  logic [KEY_BITS-1:0] arrive_key[CELLS];
  logic [CELLS-1:0] take;
  logic [CELLS-1:0] fits_q;
  logic [CELLS-1:0] fits_next;

  // a < b from short compares of each chunk, merged as a tree, because the ripple compare
  // that synthesis builds from a plain < is too slow
  function automatic logic key_less(logic [KEY_BITS-1:0] a, logic [KEY_BITS-1:0] b);
    logic [Chunks*CHUNK_BITS-1:0] wide_a;
    logic [Chunks*CHUNK_BITS-1:0] wide_b;
    logic [Chunks-1:0] less;
    logic [Chunks-1:0] equal;
    wide_a = (Chunks * CHUNK_BITS)'(a);
    wide_b = (Chunks * CHUNK_BITS)'(b);
    for (int c = 0; c < Chunks; c++) begin
      less[c]  = wide_a[c*CHUNK_BITS+:CHUNK_BITS] < wide_b[c*CHUNK_BITS+:CHUNK_BITS];
      equal[c] = wide_a[c*CHUNK_BITS+:CHUNK_BITS] == wide_b[c*CHUNK_BITS+:CHUNK_BITS];
    end
    for (int span = 1; span < Chunks; span = span * 2) begin
      for (int c = 0; c + span < Chunks; c = c + 2 * span) begin
        less[c]  = less[c+span] || (equal[c+span] && less[c]);
        equal[c] = equal[c+span] && equal[c];
      end
    end
    return less[0];
  endfunction

  // cell inputs
  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      if (i == 0) begin
        arrive_valid[i] = in_valid_i;
        arrive_key[i]   = in_key_i;
      end else begin
        arrive_valid[i] = pass_valid_q[i-1];
        arrive_key[i]   = pass_key_q[i-1];
      end
      take[i] = arrive_valid[i] && (!held_valid_q[i] || fits_q[i]);
    end
  end

  // each cell compares the key it will see next with the key it will hold next, a cycle ahead,
  // so that only a register reaches the swap. An arrival equal to the held key swaps with it,
  // which leaves the same keys in place. A key pushed out of the cell ahead is never above this
  // cell's held key nor above the key arriving now, so it takes the cell without a compare.
  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      if (i == 0) begin
        if (shift_i) begin
          fits_next[i] = !key_less(held_key_q[1], next_key_i);
        end else if (take[i]) begin
          fits_next[i] = !key_less(arrive_key[i], next_key_i);
        end else begin
          fits_next[i] = !key_less(held_key_q[i], next_key_i);
        end
      end else if (take[i-1]) begin
        fits_next[i] = 1'b1;
      end else if (take[i]) begin
        fits_next[i] = !key_less(arrive_key[i], arrive_key[i-1]);
      end else begin
        fits_next[i] = !key_less(held_key_q[i], arrive_key[i-1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fits_q <= '0;
    end else begin
      fits_q <= fits_next;
    end
  end

  // compare and swap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      pass_valid_q <= '0;
    end else if (flush_i) begin
      held_valid_q <= '0;
      pass_valid_q <= '0;
    end else if (shift_i) begin
      held_valid_q <= held_valid_q >> 1;
      pass_valid_q <= '0;
    end else begin
      for (int i = 0; i < CELLS; i++) begin
        if (take[i]) begin
          held_valid_q[i] <= 1'b1;
          pass_valid_q[i] <= held_valid_q[i];
        end else begin
          pass_valid_q[i] <= arrive_valid[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CELLS; i++) begin
      if (shift_i) begin
        if (i < CELLS - 1) begin
          held_key_q[i] <= held_key_q[i+1];
        end
      end else if (take[i]) begin
        held_key_q[i] <= arrive_key[i];
        pass_key_q[i] <= held_key_q[i];
      end else if (arrive_valid[i]) begin
        pass_key_q[i] <= arrive_key[i];
      end
    end
  end

  // k-th key, one-hot select
  always_comb begin
    kth_valid_o = |(held_valid_q & kth_select_i);
    kth_key_o   = '0;
    for (int i = 0; i < CELLS; i++) begin
      if (kth_select_i[i]) begin
        kth_key_o = kth_key_o | held_key_q[i];
      end
    end
  end

  assign head_valid_o = held_valid_q[0];
  assign head_key_o = held_key_q[0];

  // last cell drops output
  assign moving_o = |pass_valid_q[CELLS-2:0];

`ifndef SYNTHESIS
  a_held_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_valid_q[CELLS-1:1] & ~held_valid_q[CELLS-2:0]) == '0);
  a_shift_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shift_i && !flush_i |-> !in_valid_i && !moving_o);
  a_kth_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(kth_select_i));
  for (genvar i = 0; i < CELLS - 1; i++) begin : g_sorted
    a_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q[i+1] |-> held_key_q[i] <= held_key_q[i+1]);
    a_pass_behind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_q[i] |-> held_valid_q[i] && held_key_q[i] <= pass_key_q[i]);
  end
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
