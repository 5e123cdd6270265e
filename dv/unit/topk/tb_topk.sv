/* verilator coverage_off */
module tb_topk;

  import hfps_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Settle = 80;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling reset edge resets a random start state before the first clock
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  logic clear;
  logic discard;
  logic clear_busy;
  logic qry_valid;
  query_t qry;
  logic cand_valid;
  logic cand_ready;
  cand_t cand;
  logic fin_valid;
  logic fin_ready;
  tag_t fin_tag;
  thresh_t thresh;
  logic row_valid;
  logic row_ready;
  row_entry_t row;
  logic busy;

  hfps_topk #(
      .CFG        (CFG),
      .query_t    (query_t),
      .cand_t     (cand_t),
      .thresh_t   (thresh_t),
      .row_entry_t(row_entry_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .discard_i   (discard),
      .clear_busy_o(clear_busy),
      .qry_valid_i (qry_valid),
      .qry_i       (qry),
      .cand_valid_i(cand_valid),
      .cand_ready_o(cand_ready),
      .cand_i      (cand),
      .fin_valid_i (fin_valid),
      .fin_ready_o (fin_ready),
      .fin_tag_i   (fin_tag),
      .thresh_o    (thresh),
      .row_valid_o (row_valid),
      .row_ready_i (row_ready),
      .row_o       (row),
      .busy_o      (busy)
  );

  // reference model
  key_t model_keys[Queries][$];
  int model_k[Queries];
  bit model_open[Queries];
  row_entry_t expect_rows[$];
  int errors = 0;
  int rows_checked = 0;
  int thresh_checks = 0;
  longint unsigned cycle = 0;
  int ready_percent = 100;

  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  function automatic void sorted_keys(int tag, output key_t keys[$]);
    keys = model_keys[tag];
    keys.sort();
  endfunction

  function automatic void expect_row(int tag);
    key_t keys[$];
    row_entry_t entry;
    logic [IdxBits-1:0] first;
    sorted_keys(tag, keys);
    first = (keys.size() > 0) ? keys[0].nindex : '0;
    for (int p = 0; p < model_k[tag]; p++) begin
      entry.tag   = tag_t'(tag);
      entry.pos   = KBits'(p);
      entry.index = (p < keys.size()) ? keys[p].nindex : first;
      entry.last  = (p == model_k[tag] - 1);
      expect_rows.push_back(entry);
    end
  endfunction

  // k-th key never below the true k-th of what was taken
  function automatic void check_thresh_bound();
    key_t keys[$];
    for (int t = 0; t < Queries; t++) begin
      if (!model_open[t]) begin
        continue;
      end
      if (thresh.valid[t]) begin
        sorted_keys(t, keys);
        if (model_k[t] < 1 || keys.size() < model_k[t]) begin
          fail($sformatf(
               "tag %0d threshold valid with %0d of %0d entries", t, keys.size(), model_k[t]));
        end else if (thresh.key[t] < keys[model_k[t]-1]) begin
          fail($sformatf(
               "tag %0d threshold %h below k-th key %h", t, thresh.key[t], keys[model_k[t]-1]));
        end
      end
    end
  endfunction

  // exact once the chain has settled
  function automatic void check_thresh_exact(int tag);
    key_t keys[$];
    sorted_keys(tag, keys);
    thresh_checks++;
    if (keys.size() >= model_k[tag]) begin
      if (!thresh.valid[tag] || thresh.key[tag] != keys[model_k[tag]-1]) begin
        fail($sformatf(
             "tag %0d settled threshold %0b/%h, expected %h",
             tag,
             thresh.valid[tag],
             thresh.key[tag],
             keys[model_k[tag]-1]
             ));
      end
    end else if (thresh.valid[tag]) begin
      fail($sformatf(
           "tag %0d threshold valid with %0d entries, K %0d", tag, keys.size(), model_k[tag]));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !clear && !discard) begin
      check_thresh_bound();
      if (qry_valid) begin
        model_keys[qry.tag].delete();
        model_k[qry.tag] = qry.k;
        model_open[qry.tag] = 1'b1;
      end
      if (cand_valid && cand_ready) begin
        model_keys[cand.tag].push_back(cand.key);
      end
      if (fin_valid && fin_ready) begin
        expect_row(fin_tag);
        model_open[fin_tag] = 1'b0;
      end
      if (row_valid && row_ready) begin
        if (expect_rows.size() == 0) begin
          fail($sformatf("unexpected row entry %p", row));
        end else begin
          if (row !== expect_rows[0]) begin
            fail($sformatf("row entry %p, expected %p", row, expect_rows[0]));
          end
          void'(expect_rows.pop_front());
          rows_checked++;
        end
      end
    end
    if (clear || discard) begin
      expect_rows.delete();
      for (int t = 0; t < Queries; t++) begin
        model_open[t] = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    row_ready <= ($urandom_range(99) < ready_percent);
  end

  initial begin
    wait (cycle > Watchdog);
    fail("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  // stimulus
  key_t sent[Queries][$];

  function automatic key_t make_key(int tag, bit knn, int unsigned range);
    key_t key;
    if (sent[tag].size() > 0 && $urandom_range(7) == 0) begin
      return sent[tag][$urandom_range(sent[tag].size()-1)];
    end
    key.dval   = knn ? dist_t'($urandom_range(range)) : '0;
    key.nindex = IdxBits'($urandom_range((1 << IdxBits) - 1));
    sent[tag].push_back(key);
    return key;
  endfunction

  task automatic send_query(int tag, mode_e mode, int k);
    @(negedge clk);
    qry_valid = 1'b1;
    qry = '0;
    qry.tag = tag_t'(tag);
    qry.mode = mode;
    qry.k = KBits'(k);
    qry.bound = $urandom();
    @(negedge clk);
    qry_valid = 1'b0;
  endtask

  task automatic send_fin(int tag);
    @(negedge clk);
    fin_valid = 1'b1;
    fin_tag   = tag_t'(tag);
    do @(posedge clk); while (!fin_ready);
    @(negedge clk);
    fin_valid = 1'b0;
  endtask

  task automatic wait_rows();
    int guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while ((expect_rows.size() != 0 || busy) && guard < 20000);
    if (guard >= 20000) begin
      fail("rows never drained");
    end
  endtask

  // several selectors at once, candidates interleaved across tags
  task automatic run_round(int tags, int k_forced, int count_forced, int unsigned range,
                           int gap_percent, bit settle);
    int k[Queries];
    int remaining[Queries];
    bit knn[Queries];
    int order[$];
    int pick;
    for (int t = 0; t < tags; t++) begin
      k[t] = (k_forced > 0) ? k_forced : $urandom_range(1, 64);
      remaining[t] = (count_forced >= 0) ? count_forced : $urandom_range(0, 150);
      knn[t] = $urandom_range(1);
      sent[t].delete();
      send_query(t, knn[t] ? ModeKnn : ModeBall, k[t]);
    end
    forever begin
      int live[$];
      for (int t = 0; t < tags; t++) begin
        if (remaining[t] > 0) begin
          live.push_back(t);
        end
      end
      if (live.size() == 0) begin
        break;
      end
      @(negedge clk);
      if ($urandom_range(99) < gap_percent) begin
        cand_valid = 1'b0;
      end else begin
        pick = live[$urandom_range(live.size()-1)];
        cand_valid = 1'b1;
        cand.tag = tag_t'(pick);
        cand.key = make_key(pick, knn[pick], range);
        remaining[pick]--;
      end
    end
    @(negedge clk);
    cand_valid = 1'b0;
    if (settle) begin
      repeat (Settle) @(negedge clk);
      for (int t = 0; t < tags; t++) begin
        check_thresh_exact(t);
      end
    end
    for (int t = 0; t < tags; t++) begin
      order.push_back(t);
    end
    order.shuffle();
    foreach (order[i]) begin
      send_fin(order[i]);
    end
    wait_rows();
  endtask

  initial begin
    clear = 1'b0;
    discard = 1'b0;
    qry_valid = 1'b0;
    qry = '0;
    cand_valid = 1'b0;
    cand = '0;
    fin_valid = 1'b0;
    fin_tag = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // directed: K limits, short rows, overflow past 64, duplicates
    run_round(1, 1, 1, 100, 0, 1'b1);
    run_round(1, 64, 64, 1000, 0, 1'b1);
    run_round(1, 64, 200, 1000, 0, 1'b1);
    run_round(1, 5, 3, 1000, 0, 1'b1);
    run_round(1, 7, 0, 1000, 0, 1'b1);
    run_round(2, 16, 40, 2, 0, 1'b1);
    run_round(4, 64, 100, 0, 0, 1'b1);

    // random, back-to-back and with gaps
    for (int r = 0; r < 40; r++) begin
      ready_percent = (r % 3 == 0) ? 100 : ((r % 3 == 1) ? 50 : 15);
      run_round($urandom_range(1, Queries), 0, -1, (r % 2) ? 20 : 32'hFFFF_FFFF,
                (r % 4 == 0) ? 0 : 40, r % 2);
    end
    ready_percent = 100;

    // clear in mid-stream, then a fresh round
    send_query(2, ModeKnn, 10);
    repeat (30) begin
      @(negedge clk);
      cand_valid = 1'b1;
      cand.tag   = tag_t'(2);
      cand.key   = make_key(2, 1'b1, 50);
    end
    @(negedge clk);
    cand_valid = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    repeat (3) @(negedge clk);
    if (thresh.valid != '0 || row_valid || busy) begin
      fail("state left after clear");
    end
    run_round(4, 0, -1, 500, 20, 1'b1);

    // discard in the middle of a row: nothing more is sent, then clear
    send_query(1, ModeBall, 40);
    repeat (50) begin
      @(negedge clk);
      cand_valid = 1'b1;
      cand.tag   = tag_t'(1);
      cand.key   = make_key(1, 1'b0, 0);
    end
    @(negedge clk);
    cand_valid = 1'b0;
    ready_percent = 30;
    send_fin(1);
    wait (row_valid);
    @(negedge clk);
    discard = 1'b1;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (row_valid) fail("row entry while discarding");
      if (!fin_ready || !cand_ready) fail("input not ready while discarding");
    end
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    discard = 1'b0;
    ready_percent = 100;
    repeat (3) @(negedge clk);
    if (thresh.valid != '0 || row_valid || busy) begin
      fail("state left after discard and clear");
    end
    run_round(2, 0, -1, 500, 0, 1'b1);

    if (rows_checked == 0 || thresh_checks == 0) begin
      fail("nothing was checked");
    end
    if (errors == 0) begin
      $display("%0d row entries and %0d settled thresholds checked", rows_checked, thresh_checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
