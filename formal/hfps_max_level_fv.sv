module hfps_max_level_fv
  import hfps_pkg::*;
#(
    parameter int unsigned WORDS = 4,
    localparam int unsigned WordBits = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input logic [WordBits-1:0] ahead_word_i,
    input logic                wr_valid_i,
    input logic [WordBits-1:0] wr_word_i,
    input logic [LaneBits-1:0] wr_lane_i,
    input key_t                wr_key_i,
    input logic                refresh_en_i,
    input logic                rd_valid_i,
    input logic [WordBits-1:0] rd_word_i,
    input logic [WordBits-1:0] word_i
);

  logic                 clear_busy;
  logic [WordBits-1:0]  up_ahead_word;
  logic                 up_valid;
  logic [WordBits-1:0]  up_word;
  key_t                 up_key;
  logic                 idle;
  key_t [Lanes-1:0]     rd_keys;

  hfps_max_level #(
      .WORDS(WORDS)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .clear_busy_o(clear_busy),
      .ahead_word_i(ahead_word_i),
      .wr_valid_i  (wr_valid_i),
      .wr_word_i   (wr_word_i),
      .wr_lane_i   (wr_lane_i),
      .wr_key_i    (wr_key_i),
      .refresh_en_i   (refresh_en_i),
      .up_ahead_word_o(up_ahead_word),
      .up_valid_o     (up_valid),
      .up_word_o   (up_word),
      .up_key_o    (up_key),
      .idle_o      (idle),
      .rd_valid_i  (rd_valid_i),
      .rd_word_i   (rd_word_i),
      .rd_keys_o   (rd_keys)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // the owner announces each write's word a cycle ahead, writes nothing in the first cycle
  // after reset or while the level clears, and reads only while idle
  logic                live_q;
  logic [WordBits-1:0] ahead_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    ahead_word_q <= ahead_word_i;
  end

  m_write_announced :
  assume property (@(posedge clk_i) !wr_valid_i || (live_q && wr_word_i == ahead_word_q));
  m_no_write_clearing :
  assume property (@(posedge clk_i) !rst_ni || !clear_busy || !wr_valid_i);
  m_read_idle :
  assume property (@(posedge clk_i) !rst_ni || !rd_valid_i || (idle && !clear_i));

  // one word, any value, chosen in reset and held
  logic [WordBits-1:0] word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word <= word_i;
    end
  end

  logic written;
  logic pushed;
  logic popped;

  assign written = wr_valid_i && wr_word_i == word && !clear_i;
  assign pushed = dut.push && wr_word_i == word;
  assign popped = dut.pop && dut.head_word == word;

  // copies of the word in the change queue, counted at its ports
  logic [1:0] copies_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copies_q <= '0;
    end else if (clear_i) begin
      copies_q <= '0;
    end else begin
      copies_q <= copies_q + 2'(pushed) - 2'(popped);
    end
  end

  // written since the refresh last read it
  logic stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (clear_i) begin
      stale_q <= 1'b0;
    end else if (written) begin
      stale_q <= 1'b1;
    end else if (popped) begin
      stale_q <= 1'b0;
    end
  end

  a_queued_once :
  assert property (@(posedge clk_i) !rst_ni || copies_q <= 2'd1);
  a_dedup_bit :
  assert property (@(posedge clk_i) !rst_ni || dut.queued_q[word] == (copies_q == 2'd1));
  a_stale_queued :
  assert property (@(posedge clk_i) !rst_ni || !stale_q || copies_q == 2'd1);
  a_pop_queued :
  assert property (@(posedge clk_i) !rst_ni || !popped || copies_q == 2'd1);

  // the registered idle equals the state it stands for
  a_idle_exact :
  assert property (@(posedge clk_i) !rst_ni || idle == (dut.queue_empty && !dut.read_valid_q
                   && !dut.keys_valid_q && !dut.half_valid_q && !dut.quarter_valid_q
                   && !dut.pair_valid_q && !dut.clearing_q));

  c_repush :
  cover property (@(posedge clk_i) rst_ni && written && popped);
  c_write_queued :
  cover property (@(posedge clk_i) rst_ni && written && copies_q == 2'd1 && !popped);
  c_stale_popped :
  cover property (@(posedge clk_i) rst_ni && stale_q && popped && !written);
  c_idle_returns :
  cover property (@(posedge clk_i) rst_ni && !idle && dut.idle_next);
  c_all_queued :
  cover property (@(posedge clk_i) rst_ni && dut.queued_q == '1 && written);

endmodule
