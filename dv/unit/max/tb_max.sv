/* verilator coverage_off */
module tb_max;
  import hfps_pkg::*;

  localparam int unsigned Pages = 1 << CFG.page_bits;
  localparam int unsigned Words0 = Pages / Lanes;
  localparam int unsigned Words1 = (Pages / 256 > 1) ? Pages / 256 : 1;
  localparam int unsigned Words2 = (Pages / 4096 > 1) ? Pages / 4096 : 1;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned IndexPerPage = (1 << IdxBits) / Pages;
  localparam int unsigned RefreshBudget = 30;
  localparam int unsigned WalkBudget = 12;

  logic clk;
  logic rst_n;
  logic clear;
  logic discard;
  logic clear_busy;
  logic upd_valid;
  logic upd_ready;
  blkmax_t upd;
  logic walk_valid;
  logic walk_ready;
  logic sample_valid;
  logic sample_ready;
  sample_t sample;
  logic dbg_valid;
  dbg_req_t dbg_req;
  logic dbg_rsp_valid;
  dbg_data_t dbg_rsp;
  logic busy;

  // with +gated the hierarchy runs on a gated clock, woken as at the top level
  logic gated;
  logic gate_en;
  logic dut_clk;

  initial begin
    gated = $test$plusargs("gated");
  end

  assign gate_en = !gated || busy || upd_valid || walk_valid || clear || discard || dbg_valid;

  hfps_clkgate u_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  hfps_max #(
      .CFG      (CFG),
      .blkmax_t (blkmax_t),
      .sample_t (sample_t),
      .dbg_req_t(dbg_req_t)
  ) dut (
      .clk_i          (dut_clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .discard_i      (discard),
      .clear_busy_o   (clear_busy),
      .upd_valid_i    (upd_valid),
      .upd_ready_o    (upd_ready),
      .upd_i          (upd),
      .walk_valid_i   (walk_valid),
      .walk_ready_o   (walk_ready),
      .sample_valid_o (sample_valid),
      .sample_ready_i (sample_ready),
      .sample_o       (sample),
      .dbg_req_valid_i(dbg_valid),
      .dbg_req_i      (dbg_req),
      .dbg_rsp_valid_o(dbg_rsp_valid),
      .dbg_rsp_o      (dbg_rsp),
      .busy_o         (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference: the block maximum of every page and its point
  key_t ref_key[Pages];
  coord_t ref_pos[Pages];
  bit touched[Words0];
  int touched_words[$];

  int errors;
  int cycle;
  int last_progress;
  int updates;
  int walks;
  int sample_percent;
  int worst_walk;
  int worst_refresh_walk;
  int dbg_responses;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && upd_valid && upd_ready && !discard) begin
      ref_key[upd.page] = upd.key;
      ref_pos[upd.page] = upd.pos;
      updates++;
      if (!touched[upd.page/Lanes]) begin
        touched[upd.page/Lanes] = 1'b1;
        touched_words.push_back(upd.page / Lanes);
      end
      last_progress <= cycle;
    end
    if (dbg_rsp_valid) begin
      dbg_responses++;
    end
  end

  // handshake cycles for the budget checks
  int update_taken;
  int walk_taken;

  always @(posedge clk) begin
    if (rst_n && upd_valid && upd_ready) begin
      update_taken = cycle;
    end
    if (rst_n && walk_valid && walk_ready) begin
      walk_taken = cycle;
    end
  end

  always @(negedge clk) begin
    sample_ready <= ($urandom_range(99) < sample_percent);
  end

  function automatic key_t max_of(key_t a, key_t b);
    return (b > a) ? b : a;
  endfunction

  // a key of page p, unique to the page through its index
  function automatic key_t make_key(int page, int style);
    key_t k;
    logic [IdxBits-1:0] index;
    index = IdxBits'(page * IndexPerPage + $urandom_range(IndexPerPage - 1));
    k.nindex = ~index;
    case (style)
      0: k.dval = dist_t'($urandom());
      1: k.dval = dist_t'($urandom_range(3));
      2: k.dval = '0;
      3: k.dval = dist_t'($urandom_range(1, 100));
      default: k.dval = ($urandom_range(1) != 0) ? '1 : MaxSqDist + 1;
    endcase
    return k;
  endfunction

  function automatic coord_t make_pos();
    return coord_t'({$urandom(), $urandom()});
  endfunction

  task automatic send_update(int page, key_t key);
    upd_valid = 1'b1;
    upd.page  = page_t'(page);
    upd.key   = key;
    upd.pos   = make_pos();
    #1;
    while (!upd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic idle_cycles(int n);
    upd_valid = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  // a burst of updates with the hazards of a word refreshed while written
  task automatic update_burst(int count, int style, int span);
    int base;
    int recent[$];
    base = $urandom_range(Pages - 1);
    for (int n = 0; n < count; n++) begin
      int page;
      case ($urandom_range(
          5
      ))
        0, 1: page = (base + $urandom_range(span)) % Pages;
        2: page = (recent.size() > 0) ? recent[$urandom_range(recent.size()-1)] : base;
        3:
        page = (recent.size() > 0) ? (recent[$] / Lanes) * Lanes + $urandom_range(Lanes - 1) : base;
        default: page = $urandom_range(Pages - 1);
      endcase
      send_update(page, make_key(page, style));
      recent.push_back(page);
      if (recent.size() > 8) begin
        void'(recent.pop_front());
      end
      if ($urandom_range(99) < 30) begin
        idle_cycles($urandom_range(1, 9));
      end
    end
    upd_valid = 1'b0;
  endtask

  function automatic int ref_argmax();
    int best;
    best = 0;
    for (int p = 1; p < Pages; p++) begin
      if (ref_key[p] > ref_key[best]) begin
        best = p;
      end
    end
    return best;
  endfunction

  task automatic walk_and_check(int start_cycle);
    walk_valid = 1'b1;
    #1;
    while (!walk_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    walk_valid = 1'b0;
    check_sample(start_cycle);
  endtask

  // waits for the sample of a walk taken at the last edge
  task automatic check_sample(int start_cycle);
    int best;
    int walk_cycle;
    best = ref_argmax();
    walk_cycle = cycle;
    while (!(sample_valid && sample_ready)) begin
      @(negedge clk);
      #1;
      if (cycle - walk_cycle > Watchdog) begin
        $error("walk never answered");
        errors++;
        finish_test();
      end
    end
    if (sample_percent == 100 && cycle - walk_cycle > worst_walk) begin
      worst_walk = cycle - walk_cycle;
    end
    if (sample_percent == 100 && start_cycle >= 0 && cycle - start_cycle > worst_refresh_walk) begin
      worst_refresh_walk = cycle - start_cycle;
    end
    if (sample.key != ref_key[best] || sample.page != page_t'(best) || sample.pos != ref_pos[best])
        begin
      $error("walk %0d: key %h page %0d pos %h, expected key %h page %0d pos %h", walk_cycle,
             sample.key, sample.page, sample.pos, ref_key[best], best, ref_pos[best]);
      errors++;
    end
    @(negedge clk);
    walks++;
    last_progress = cycle;
  endtask

  task automatic dbg_read(dbg_table_e sel, int addr, output dbg_data_t data);
    int start;
    dbg_valid = 1'b1;
    dbg_req.table_sel = sel;
    dbg_req.addr = 20'(addr);
    @(negedge clk);
    dbg_valid = 1'b0;
    start = cycle;
    while (!dbg_rsp_valid) begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $error("debug read of table %0d entry %0d never answered", sel, addr);
        errors++;
        finish_test();
      end
    end
    data = dbg_rsp;
    last_progress = cycle;
    @(negedge clk);
  endtask

  // every entry equals the maximum of its 16 children, through the debug window
  task automatic check_levels(logic full);
    key_t level1[Words0];
    key_t level2[Words1];
    key_t level3[Words2];
    key_t top;
    dbg_data_t data;
    int words[$];
    if (full) begin
      for (int w = 0; w < Words0; w++) begin
        words.push_back(w);
      end
    end else begin
      words = touched_words;
      repeat (4) words.push_back($urandom_range(Words0 - 1));
    end
    foreach (words[i]) begin
      int   w;
      key_t best;
      w = words[i];
      best = '0;
      for (int l = 0; l < Lanes; l++) begin
        dbg_read(DbgLevel0, w * Lanes + l, data);
        if (key_t'(data) != ref_key[w*Lanes+l] || data[DbgDataBits-1:KeyBits] != '0) begin
          $error("level 0 entry %0d reads %h, expected %h", w * Lanes + l, data,
                 ref_key[w*Lanes+l]);
          errors++;
        end
        best = max_of(best, ref_key[w*Lanes+l]);
      end
      dbg_read(DbgLevel1, w, data);
      if (key_t'(data) != best) begin
        $error("level 1 entry %0d reads %h, children give %h", w, data, best);
        errors++;
      end
    end
    foreach (touched_words[i]) begin
      touched[touched_words[i]] = 1'b0;
    end
    touched_words.delete();

    // the upper levels in full, each against the level below as read back
    for (int e = 0; e < Words0; e++) begin
      key_t best;
      best = '0;
      for (int l = 0; l < Lanes; l++) begin
        best = max_of(best, ref_key[e*Lanes+l]);
      end
      level1[e] = best;
    end
    for (int e = 0; e < Words2 * Lanes; e++) begin
      key_t best;
      dbg_read(DbgLevel2, e, data);
      best = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (e * Lanes + l < Words0) begin
          best = max_of(best, level1[e*Lanes+l]);
        end
      end
      if (e < Words1) begin
        level2[e] = key_t'(data);
      end
      if (key_t'(data) != best) begin
        $error("level 2 entry %0d reads %h, children give %h", e, data, best);
        errors++;
      end
    end
    for (int e = 0; e < Lanes; e++) begin
      key_t best;
      dbg_read(DbgLevel3, e, data);
      best = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (e * Lanes + l < Words1) begin
          best = max_of(best, level2[e*Lanes+l]);
        end
      end
      if (e < Words2) begin
        level3[e] = key_t'(data);
      end
      if (key_t'(data) != best) begin
        $error("level 3 entry %0d reads %h, children give %h", e, data, best);
        errors++;
      end
    end
    dbg_read(DbgTop, 0, data);
    top = '0;
    for (int e = 0; e < Words2; e++) begin
      top = max_of(top, level3[e]);
    end
    if (key_t'(data) != top) begin
      $error("top reads %h, children give %h", data, top);
      errors++;
    end
    begin
      int p;
      p = $urandom_range(Pages - 1);
      dbg_read(DbgLeaf, p, data);
      if (ref_key[p] != '0 && coord_t'(data) != ref_pos[p]) begin
        $error("leaf %0d reads %h, expected %h", p, data, ref_pos[p]);
        errors++;
      end
    end
  endtask

  task automatic clear_job();
    int start;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    start = cycle;
    while (clear_busy || busy) begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $error("clear never finished");
        errors++;
        finish_test();
      end
    end
    if (cycle - start > Words0 + 16) begin
      $error("clear took %0d cycles", cycle - start);
      errors++;
    end
    for (int p = 0; p < Pages; p++) begin
      ref_key[p] = '0;
    end
    foreach (touched_words[i]) begin
      touched[touched_words[i]] = 1'b0;
    end
    touched_words.delete();
    last_progress = cycle;
  endtask

  task automatic finish_test();
    if (errors == 0 && walks > 0) begin
      $display("updates %0d walks %0d, walk %0d cycles, last update to sample %0d cycles", updates,
               walks, worst_walk, worst_refresh_walk);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  int budget_walks;
  int walk_fastest;
  int walk_slowest;
  int refresh_slowest;
  int total_slowest;

  task automatic wait_idle();
    int start;
    start = cycle;
    while (busy) begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $error("hierarchy never went idle");
        errors++;
        finish_test();
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // cycles from the walk handshake until the sample is presented, with sample ready high
  task automatic timed_walk(output int answered);
    int best;
    walk_valid = 1'b1;
    #1;
    while (!walk_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    walk_valid = 1'b0;
    upd_valid = 1'b0;
    best = ref_argmax();
    while (!sample_valid) begin
      @(negedge clk);
      if (cycle - walk_taken > Watchdog) begin
        $error("walk never answered");
        errors++;
        finish_test();
      end
    end
    answered = cycle;
    if (sample.key != ref_key[best] || sample.page != page_t'(best) || sample.pos != ref_pos[best])
        begin
      $error("budget walk %0d: key %h page %0d, expected key %h page %0d", walk_taken, sample.key,
             sample.page, ref_key[best], best);
      errors++;
    end
    @(negedge clk);
    walks++;
    budget_walks++;
    last_progress = cycle;
  endtask

  task automatic walk_alone();
    int answered;
    wait_idle();
    timed_walk(answered);
    if (answered - walk_taken < walk_fastest) begin
      walk_fastest = answered - walk_taken;
    end
    if (answered - walk_taken > walk_slowest) begin
      walk_slowest = answered - walk_taken;
    end
    if (answered - walk_taken > WalkBudget) begin
      $error("walk with nothing to refresh took %0d cycles, budget %0d", answered - walk_taken,
             WalkBudget);
      errors++;
    end
  endtask

  // the refresh share is the whole time less the fastest walk with nothing to refresh
  task automatic check_refresh(int answered, string what);
    int total;
    int refresh;
    total   = answered - update_taken;
    refresh = total - walk_fastest;
    if (total > total_slowest) begin
      total_slowest = total;
    end
    if (refresh > refresh_slowest) begin
      refresh_slowest = refresh;
    end
    if (refresh > RefreshBudget) begin
      $error("%s: last update to sample %0d cycles, refresh %0d, budget %0d", what, total, refresh,
             RefreshBudget);
      errors++;
    end
  endtask

  function automatic key_t top_key_at(int page);
    key_t k;
    k = ref_key[ref_argmax()];
    k.dval = (k.dval == '1) ? k.dval : k.dval + 1;
    k.nindex = ~IdxBits'(page * IndexPerPage);
    return k;
  endfunction

  // single changes and short update trains, each walk requested right after the last update
  task automatic budget_test(int trials);
    int answered;
    walk_fastest = Watchdog;
    walk_slowest = 0;
    refresh_slowest = 0;
    total_slowest = 0;
    budget_walks = 0;
    sample_percent = 100;

    clear_job();
    for (int p = 0; p < Pages; p++) begin
      send_update(p, make_key(p, 0));
    end
    upd_valid = 1'b0;
    walk_and_check(-1);

    for (int n = 0; n < 8; n++) begin
      walk_alone();
    end

    for (int n = 0; n < trials; n++) begin
      int page;
      key_t k;
      page = $urandom_range(Pages - 1);
      case (n % 4)
        0: k = top_key_at(page);
        1: begin
          page = ref_argmax();
          k = make_key(page, 3);
        end
        2: k = make_key(page, 1);
        default: k = top_key_at(page);
      endcase
      wait_idle();
      if (n % 4 == 3) begin
        // update taken in the cycle of the walk request
        upd_valid = 1'b1;
        upd.page = page_t'(page);
        upd.key = k;
        upd.pos = make_pos();
        timed_walk(answered);
        if (update_taken != walk_taken) begin
          $error("update and walk not taken together");
          errors++;
        end
        check_refresh(answered, "update in the walk cycle");
      end else begin
        send_update(page, k);
        upd_valid = 1'b0;
        timed_walk(answered);
        check_refresh(answered, "single update");
      end
      walk_alone();
    end

    // trains of updates over consecutive pages, one every 7 cycles as from a late iteration
    for (int n = 0; n < trials / 4; n++) begin
      int base;
      int count;
      base  = $urandom_range(Pages - 64);
      count = $urandom_range(2, 40);
      wait_idle();
      for (int i = 0; i < count; i++) begin
        send_update(base + i, (i == count / 2) ? top_key_at(base + i) : make_key(base + i, 1));
        idle_cycles(6);
      end
      send_update(base + count, make_key(base + count, 1));
      upd_valid = 1'b0;
      timed_walk(answered);
      check_refresh(answered, $sformatf("train of %0d updates", count + 1));
    end

    check_levels(1'b0);
    worst_refresh_walk = total_slowest;
    $display("budget: %0d walks, walk alone %0d to %0d cycles, last update to sample up to %0d",
             budget_walks, walk_fastest, walk_slowest, total_slowest);
    $display("budget: refresh up to %0d cycles (budget %0d), walk budget %0d", refresh_slowest,
             RefreshBudget, WalkBudget);
  endtask

  int rounds;

  initial begin
    dbg_data_t data;
    int start;
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 12;
    end
    // a real falling edge, so the asynchronous reset acts from any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    discard = 1'b0;
    upd_valid = 1'b0;
    upd = '0;
    walk_valid = 1'b0;
    dbg_valid = 1'b0;
    dbg_req = '0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    walks = 0;
    updates = 0;
    worst_walk = 0;
    worst_refresh_walk = 0;
    dbg_responses = 0;
    sample_percent = 100;
    for (int p = 0; p < Pages; p++) begin
      ref_key[p] = '0;
      ref_pos[p] = '0;
    end
    for (int w = 0; w < Words0; w++) begin
      touched[w] = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if ($test$plusargs("budget")) begin
      budget_test(40);
      clear_job();
      finish_test();
    end

    clear_job();

    // first iteration writes every page
    for (int p = 0; p < Pages; p++) begin
      send_update(p, make_key(p, 0));
    end
    upd_valid = 1'b0;
    walk_and_check(-1);
    check_levels(1'b1);

    // partial updates then a walk, as in later iterations
    for (int round = 0; round < rounds; round++) begin
      sample_percent = (round % 3 == 0) ? 100 : 40;
      update_burst($urandom_range(1, 200), round % 5, $urandom_range(16, 600));
      walk_and_check(-1);
      check_levels(round == rounds - 1);
      // a single update right before the walk measures refresh plus walk
      sample_percent = 100;
      begin
        int   page;
        key_t k;
        page = $urandom_range(Pages - 1);
        k = ref_key[ref_argmax()];
        k.dval = (k.dval == '1) ? k.dval : k.dval + 1;
        k.nindex = ~IdxBits'(page * IndexPerPage);
        start = cycle;
        send_update(page, k);
        upd_valid = 1'b0;
        walk_and_check(start);
      end
    end

    // an update taken in the cycle of the walk request is seen by the walk
    begin
      int   page;
      key_t k;
      page = $urandom_range(Pages - 1);
      k = ref_key[ref_argmax()];
      k.dval = (k.dval == '1) ? k.dval : k.dval + 1;
      k.nindex = ~IdxBits'(page * IndexPerPage);
      upd_valid = 1'b1;
      upd.page = page_t'(page);
      upd.key = k;
      upd.pos = make_pos();
      walk_valid = 1'b1;
      #1;
      if (!upd_ready || !walk_ready) begin
        $error("update and walk not taken together");
        errors++;
      end
      @(negedge clk);
      upd_valid  = 1'b0;
      walk_valid = 1'b0;
      check_sample(-1);
    end

    // only one live key, every other key dead
    clear_job();
    for (int p = 0; p < Pages; p += 7) begin
      send_update(p, make_key(p, 2));
    end
    send_update(Pages / 2 + 3, make_key(Pages / 2 + 3, 3));
    upd_valid = 1'b0;
    walk_and_check(-1);
    send_update(Pages / 2 + 3, make_key(Pages / 2 + 3, 2));
    send_update(Pages - 1, make_key(Pages - 1, 3));
    upd_valid = 1'b0;
    walk_and_check(-1);
    check_levels(1'b0);

    // a small job after a large one inherits nothing
    for (int p = 0; p < Pages; p += 3) begin
      send_update(p, make_key(p, 4));
    end
    upd_valid = 1'b0;
    walk_and_check(-1);
    clear_job();
    for (int w = 0; w < Words2 * Lanes; w++) begin
      dbg_read(DbgLevel2, w, data);
      if (data != '0) begin
        $error("level 2 entry %0d survived the clear", w);
        errors++;
      end
    end
    for (int p = 0; p < 90; p++) begin
      send_update(p, make_key(p, 3));
    end
    upd_valid = 1'b0;
    walk_and_check(-1);
    check_levels(1'b1);

    // ignored debug selects give no response
    begin
      int answered_before;
      answered_before = dbg_responses;
      dbg_valid = 1'b1;
      dbg_req.table_sel = DbgOccBitmap;
      dbg_req.addr = '0;
      @(negedge clk);
      dbg_req.table_sel = DbgPageDist;
      @(negedge clk);
      dbg_valid = 1'b0;
      repeat (10) @(negedge clk);
      if (dbg_responses != answered_before) begin
        $error("debug select of another unit answered");
        errors++;
      end
    end

    // discard drops updates and walks
    discard = 1'b1;
    for (int n = 0; n < 50; n++) begin
      int page;
      page = $urandom_range(Pages - 1);
      upd_valid = 1'b1;
      upd.page = page_t'(page);
      upd.key = '1;
      upd.pos = make_pos();
      #1;
      if (!upd_ready) begin
        $error("update not taken while discarding");
        errors++;
      end
      @(negedge clk);
    end
    upd_valid  = 1'b0;
    walk_valid = 1'b1;
    #1;
    if (!walk_ready) begin
      $error("walk not taken while discarding");
      errors++;
    end
    @(negedge clk);
    walk_valid = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (sample_valid) begin
        $error("sample while discarding");
        errors++;
      end
    end
    discard = 1'b0;
    repeat (2) @(negedge clk);
    walk_and_check(-1);

    // reset during an update burst, then a new job
    fork
      update_burst(150, 0, 400);
      begin
        repeat ($urandom_range(30, 80)) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) begin
          #1;
          if (upd_ready || walk_ready || sample_valid || dbg_rsp_valid || busy) begin
            $error("hierarchy not quiet in reset");
            errors++;
          end
          @(negedge clk);
        end
        rst_n = 1'b1;
      end
    join
    clear_job();
    update_burst(100, 3, 50);
    walk_and_check(-1);
    check_levels(1'b0);

    clear_job();
    finish_test();
  end

  // a hang anywhere fails the test
  initial begin
    forever begin
      @(negedge clk);
      if (cycle - last_progress > 4 * Watchdog) begin
        $error("watchdog: no progress for %0d cycles", 4 * Watchdog);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

endmodule
/* verilator coverage_on */
