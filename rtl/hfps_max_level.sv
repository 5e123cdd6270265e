module hfps_max_level
  import hfps_pkg::*;
#(
    parameter int unsigned WORDS = 1024,
    localparam int unsigned WordBits = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    output logic                clear_busy_o,
    input  logic [WordBits-1:0] ahead_word_i,
    input  logic                wr_valid_i,
    input  logic [WordBits-1:0] wr_word_i,
    input  logic [LaneBits-1:0] wr_lane_i,
    input  key_t                wr_key_i,
    input  logic                refresh_en_i,
    output logic [WordBits-1:0] up_ahead_word_o,
    output logic                up_valid_o,
    output logic [WordBits-1:0] up_word_o,
    output key_t                up_key_o,
    output logic                idle_o,
    input  logic                rd_valid_i,
    input  logic [WordBits-1:0] rd_word_i,
    output key_t [   Lanes-1:0] rd_keys_o
);

  typedef logic [WordBits-1:0] word_t;

  localparam int unsigned ChunkBits = 7;
  localparam int unsigned Chunks = (KeyBits + ChunkBits - 1) / ChunkBits;

  // synthesis builds a wide magnitude compare as one ripple chain, about 1.3 ns at the
  // slow corner for a key, so the keys are compared in short chunks that are then merged.
  function automatic logic greater(key_t a, key_t b);
    logic [Chunks*ChunkBits-1:0] wide_a;
    logic [Chunks*ChunkBits-1:0] wide_b;
    logic [Chunks-1:0] chunk_greater;
    logic [Chunks-1:0] chunk_equal;
    logic result;
    wide_a = (Chunks * ChunkBits)'(a);
    wide_b = (Chunks * ChunkBits)'(b);
    for (int k = 0; k < Chunks; k++) begin
      chunk_greater[k] = wide_a[k*ChunkBits+:ChunkBits] > wide_b[k*ChunkBits+:ChunkBits];
      chunk_equal[k]   = wide_a[k*ChunkBits+:ChunkBits] == wide_b[k*ChunkBits+:ChunkBits];
    end
    result = 1'b0;
    for (int k = 0; k < Chunks; k++) begin
      result = chunk_greater[k] || (chunk_equal[k] && result);
    end
    return result;
  endfunction

  function automatic key_t max_key(key_t a, key_t b);
    return greater(b, a) ? b : a;
  endfunction

  // clear of all banks
  logic  clearing_q;
  word_t clear_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b0;
      clear_word_q <= '0;
    end else if (clear_i) begin
      clearing_q   <= 1'b1;
      clear_word_q <= '0;
    end else if (clearing_q) begin
      clear_word_q <= clear_word_q + 1'b1;
      if (clear_word_q == word_t'(WORDS - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  assign clear_busy_o = clearing_q;

  // change queue
  logic              pop;
  logic              push;
  logic              head_valid;
  word_t             head_word;
  logic              queue_empty;
  logic  [WORDS-1:0] queued_q;
  logic              popped_now;
  logic              ahead_queued;
  logic              ahead_queued_q;
  word_t             write_word_q;

  // the look-ahead word registered gives the write word on a register of its own, so
  // that the compares below do not load the write word's wide decode
  always_ff @(posedge clk_i) begin
    write_word_q <= ahead_word_i;
  end

  // the dedup bit is looked up a cycle ahead of the write so that the wide
  // select ends in a register, with this cycle's push and pop folded in as
  // they land first
  always_comb begin
    if (push && write_word_q == ahead_word_i) begin
      ahead_queued = 1'b1;
    end else if (pop && head_word == ahead_word_i) begin
      ahead_queued = 1'b0;
    end else begin
      // the look-ahead word has no valid and may point past the end, where the result is unused
      ahead_queued = (int'(ahead_word_i) < WORDS) ? queued_q[ahead_word_i] : queued_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_queued_q <= 1'b0;
    end else begin
      ahead_queued_q <= ahead_queued;
    end
  end

  // a word popped in this cycle reads the banks before the concurrent write
  // lands, so that write must queue the word again
  assign popped_now = pop && head_word == write_word_q;
  assign push = wr_valid_i && !clearing_q && (!ahead_queued_q || popped_now);
  assign pop = head_valid && refresh_en_i && !clearing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else if (clear_i) begin
      queued_q <= '0;
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        if (push && wr_word_i == word_t'(w)) begin
          queued_q[w] <= 1'b1;
        end else if (pop && head_word == word_t'(w)) begin
          queued_q[w] <= 1'b0;
        end
      end
    end
  end

  hfps_max_fifo #(
      .DEPTH(WORDS),
      .WIDTH(WordBits)
  ) u_changes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .push_i     (push),
      .push_data_i(wr_word_i),
      .out_valid_o(head_valid),
      .pop_i      (pop),
      .out_data_o (head_word),
      .empty_o    (queue_empty)
  );

  // key banks, one per lane
  logic  bank_re;
  word_t bank_raddr;
  word_t bank_waddr;

  // a one-word bank is addressed at 0, because its one address bit has a spare code
  // that the registers can hold before reset
  assign bank_re = pop || rd_valid_i;
  assign bank_raddr = (WORDS > 1) ? (pop ? head_word : rd_word_i) : '0;
  assign bank_waddr = (WORDS > 1) ? (clearing_q ? clear_word_q : wr_word_i) : '0;

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    hfps_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(KeyBits)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (bank_re),
        .raddr_i(bank_raddr),
        .rdata_o(rd_keys_o[b]),
        .we_i   (clearing_q || (wr_valid_i && wr_lane_i == LaneBits'(b))),
        .waddr_i(bank_waddr),
        .wdata_i(clearing_q ? key_t'('0) : wr_key_i)
    );
  end

  // refresh pipeline
  logic                read_valid_q;
  word_t               read_word_q;
  logic                keys_valid_q;
  word_t               keys_word_q;
  key_t  [  Lanes-1:0] keys_q;
  logic                half_valid_q;
  word_t               half_word_q;
  key_t  [Lanes/2-1:0] half_q;
  logic                quarter_valid_q;
  word_t               quarter_word_q;
  key_t  [Lanes/4-1:0] quarter_q;
  logic                pair_valid_q;
  word_t               pair_word_q;
  key_t  [Lanes/8-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      keys_valid_q <= 1'b0;
      half_valid_q <= 1'b0;
      quarter_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
    end else if (clear_i) begin
      read_valid_q <= 1'b0;
      keys_valid_q <= 1'b0;
      half_valid_q <= 1'b0;
      quarter_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pop;
      keys_valid_q <= read_valid_q;
      half_valid_q <= keys_valid_q;
      quarter_valid_q <= half_valid_q;
      pair_valid_q <= quarter_valid_q;
    end
  end

  // the pairs of the half stage are compared as the banks are read, and the later
  // stages compare every key that can win one node of the next stage with every key
  // that can win its neighbour, so each stage after the read, and the key sent up,
  // only select a registered result.
  logic [Lanes/2-1:0] keys_pick_q;
  logic [Lanes/2-1:0] half_pick_q;
  logic [Lanes/4-1:0][1:0][1:0] half_cross_q;
  logic [Lanes/4-1:0] quarter_pick;
  key_t [Lanes/4-1:0] quarter_next;
  logic [Lanes/4-1:0] quarter_pick_q;
  logic [Lanes/8-1:0][1:0][1:0] cross_q;
  logic [Lanes/8-1:0] pair_pick_q;
  logic [1:0][1:0] pair_cross_q;

  always_comb begin
    for (int i = 0; i < Lanes / 4; i++) begin
      quarter_pick[i] = half_cross_q[i][half_pick_q[2*i]][half_pick_q[2*i+1]];
      quarter_next[i] = quarter_pick[i] ? half_q[2*i+1] : half_q[2*i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      read_word_q <= head_word;
    end
    if (read_valid_q) begin
      keys_word_q <= read_word_q;
      keys_q <= rd_keys_o;
      for (int i = 0; i < Lanes / 2; i++) begin
        keys_pick_q[i] <= greater(rd_keys_o[2*i+1], rd_keys_o[2*i]);
      end
    end
    if (keys_valid_q) begin
      half_word_q <= keys_word_q;
      for (int i = 0; i < Lanes / 2; i++) begin
        half_pick_q[i] <= keys_pick_q[i];
        half_q[i] <= keys_pick_q[i] ? keys_q[2*i+1] : keys_q[2*i];
      end
      for (int i = 0; i < Lanes / 4; i++) begin
        for (int left = 0; left < 2; left++) begin
          for (int right = 0; right < 2; right++) begin
            half_cross_q[i][left][right] <= greater(keys_q[4*i+2+right], keys_q[4*i+left]);
          end
        end
      end
    end
    if (half_valid_q) begin
      quarter_word_q <= half_word_q;
      for (int i = 0; i < Lanes / 4; i++) begin
        quarter_pick_q[i] <= quarter_pick[i];
        quarter_q[i] <= quarter_next[i];
      end
      for (int i = 0; i < Lanes / 8; i++) begin
        for (int left = 0; left < 2; left++) begin
          for (int right = 0; right < 2; right++) begin
            cross_q[i][left][right] <= greater(half_q[4*i+2+right], half_q[4*i+left]);
          end
        end
      end
    end
    if (quarter_valid_q) begin
      pair_word_q <= quarter_word_q;
      for (int i = 0; i < Lanes / 8; i++) begin
        pair_pick_q[i] <= cross_q[i][quarter_pick_q[2*i]][quarter_pick_q[2*i+1]];
        pair_q[i] <= cross_q[i][quarter_pick_q[2*i]][quarter_pick_q[2*i+1]] ? quarter_q[2*i+1]
                                                                           : quarter_q[2*i];
      end
      for (int left = 0; left < 2; left++) begin
        for (int right = 0; right < 2; right++) begin
          pair_cross_q[left][right] <= greater(quarter_q[2+right], quarter_q[left]);
        end
      end
    end
  end

  assign up_ahead_word_o = quarter_word_q;
  assign up_valid_o = pair_valid_q;
  assign up_word_o = pair_word_q;
  assign up_key_o = pair_cross_q[pair_pick_q[0]][pair_pick_q[1]] ? pair_q[1] : pair_q[0];

  // idle register
  logic idle_q;
  logic idle_next;

  // idle is registered from next-state terms so that the levels above take their
  // refresh enable, and so their pop and bank address, from a register. A level can
  // only be idle next cycle with an empty queue, no push, and at most its pair stage
  // or the last clear word left.
  assign idle_next = queue_empty && !push && !read_valid_q && !keys_valid_q && !half_valid_q
                  && !quarter_valid_q && (!clearing_q || clear_word_q == word_t'(WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else if (clear_i) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_next;
    end
  end

  assign idle_o = idle_q;

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    a_lanes: assert (Lanes == 16);
  end

  a_read_alone: assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop && rd_valid_i));
  a_read_when_idle: assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> idle_o);
  a_no_write_while_clearing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    clearing_q |-> !wr_valid_i);
  a_word_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> int'(wr_word_i) < WORDS);
  a_ahead_word: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> wr_word_i == $past(ahead_word_i));
  a_write_word: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> write_word_q == wr_word_i);
  a_ahead_queued: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i && !clearing_q |-> ahead_queued_q == queued_q[wr_word_i]);
  a_queued_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_empty |-> queued_q == '0);
  a_idle_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_q == (queue_empty && !read_valid_q && !keys_valid_q && !half_valid_q
               && !quarter_valid_q && !pair_valid_q && !clearing_q));
  for (genvar i = 0; i < Lanes / 2; i++) begin : g_half_check
    a_half_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
      keys_valid_q && !$isunknown({keys_q[2*i], keys_q[2*i+1]})
        |-> keys_pick_q[i] == greater(keys_q[2*i+1], keys_q[2*i]));
  end
  for (genvar i = 0; i < Lanes / 4; i++) begin : g_quarter_check
    a_quarter_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
      half_valid_q && !$isunknown({half_q[2*i], half_q[2*i+1]})
        |-> quarter_next[i] == max_key(half_q[2*i], half_q[2*i+1]));
  end
  a_up_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_q && !$isunknown(pair_q) |-> up_key_o == max_key(pair_q[0], pair_q[1]));
  a_pop_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({pop, push, wr_valid_i, rd_valid_i, refresh_en_i}));
  // verilog_format: on
`endif

endmodule
