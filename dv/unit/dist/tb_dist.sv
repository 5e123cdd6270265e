/* verilator coverage_off */
module tb_dist;
  import hfps_pkg::*;

  localparam int unsigned Watchdog = 20000;
  localparam int unsigned MaxX = (1 << XBits) - 1;
  localparam int unsigned MaxY = (1 << YBits) - 1;
  localparam int unsigned MaxZ = (1 << ZBits) - 1;

  logic clk;
  logic rst_n;
  logic clear;
  logic discard;
  logic qry_valid;
  query_t qry;
  logic dlv_valid;
  logic dlv_ready;
  page_dlv_t dlv;
  logic ret_valid;
  logic ret_ready;
  page_ret_t ret;
  logic upd_valid;
  logic upd_ready;
  blkmax_t upd;
  logic retire_valid;
  tag_t retire_tag;
  logic cand_valid;
  logic cand_ready;
  cand_t cand;
  thresh_t thresh;
  logic [LaneBits:0] evals;
  logic busy;

  // with +gated the lanes run on a gated clock, woken as at the top level
  logic gated;
  logic gate_en;
  logic dut_clk;

  initial begin
    gated = $test$plusargs("gated");
  end

  assign gate_en = !gated || busy || dlv_valid || qry_valid || clear || discard;

  hfps_clkgate u_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  hfps_dist #(
      .CFG       (CFG),
      .query_t   (query_t),
      .page_dlv_t(page_dlv_t),
      .page_ret_t(page_ret_t),
      .blkmax_t  (blkmax_t),
      .cand_t    (cand_t),
      .thresh_t  (thresh_t)
  ) dut (
      .clk_i         (dut_clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .discard_i     (discard),
      .qry_valid_i   (qry_valid),
      .qry_i         (qry),
      .dlv_valid_i   (dlv_valid),
      .dlv_ready_o   (dlv_ready),
      .dlv_i         (dlv),
      .ret_valid_o   (ret_valid),
      .ret_ready_i   (ret_ready),
      .ret_o         (ret),
      .upd_valid_o   (upd_valid),
      .upd_ready_i   (upd_ready),
      .upd_o         (upd),
      .retire_valid_o(retire_valid),
      .retire_tag_o  (retire_tag),
      .cand_valid_o  (cand_valid),
      .cand_ready_i  (cand_ready),
      .cand_o        (cand),
      .thresh_i      (thresh),
      .evals_o       (evals),
      .busy_o        (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model of the lanes, from the update and grouping rules
  typedef struct {
    int        seq;
    tag_t      tag;
    logic      fps;
    logic      write;
    page_ret_t ret;
    logic      has_upd;
    blkmax_t   upd;
    int        evals;
  } exp_page_t;

  typedef struct {
    int    seq;
    cand_t cand;
    logic  thr_valid;
    key_t  thr_key;
  } exp_cand_t;

  query_t queries[Queries];
  exp_page_t exp_ret[$];
  exp_page_t exp_upd[$];
  exp_page_t exp_retire[$];
  exp_cand_t exp_cands[$];
  cand_t got_cands[$];
  int got_cand_seq[$];
  int retire_cands_seen[int];
  int page_open[Queries];

  int errors;
  int pages_sent;
  int rets_seen;
  int upds_seen;
  int retires_seen;
  int cands_seen;
  longint evals_expected;
  longint evals_seen;
  int last_progress;
  int cycle;
  int ret_percent;
  int upd_percent;
  int cand_percent;
  int first_upd_latency;
  int dlv_stalls;
  logic track_stalls;

  function automatic longint unsigned sq_dist(coord_t a, coord_t b);
    longint dx;
    longint dy;
    longint dz;
    dx = longint'(a.x) - longint'(b.x);
    dy = longint'(a.y) - longint'(b.y);
    dz = longint'(a.z) - longint'(b.z);
    return dx * dx + dy * dy + dz * dz;
  endfunction

  function automatic logic key_less(key_t a, key_t b);
    return {a.dval, a.nindex} < {b.dval, b.nindex};
  endfunction

  // expected outputs of one delivered page
  function automatic void model_page(page_dlv_t p, int seq);
    query_t q;
    exp_page_t e;
    longint unsigned d;
    dist_t dnew;
    key_t best_key;
    coord_t best_pos;
    logic any_change;
    exp_cand_t c;
    q = queries[p.tag];
    e.seq = seq;
    e.tag = p.tag;
    e.fps = q.mode == ModeFps;
    e.ret.line = p.line;
    e.ret.dval = p.dval;
    e.evals = 0;
    best_key = '0;
    best_pos = '0;
    any_change = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (!p.mask[i]) begin
        continue;
      end
      d = sq_dist(p.slot[i].pos, q.center.pos);
      if (d > longint'(MaxSqDist)) begin
        $error("generator made an impossible distance %0d", d);
      end
      if (e.fps) begin
        e.evals++;
        if (p.slot[i].index == q.center.index) begin
          dnew = '0;
        end else if (d + 1 < longint'(p.dval[i])) begin
          dnew = dist_t'(d + 1);
        end else begin
          dnew = p.dval[i];
        end
        if (dnew != p.dval[i]) begin
          any_change = 1'b1;
        end
        e.ret.dval[i] = dnew;
        if (key_less(best_key, '{dval: dnew, nindex: ~p.slot[i].index})) begin
          best_key = '{dval: dnew, nindex: ~p.slot[i].index};
          best_pos = p.slot[i].pos;
        end
      end else begin
        if (q.mode == ModeBall && !(d < longint'(q.bound))) begin
          continue;
        end
        c.seq = seq;
        c.cand.tag = p.tag;
        c.cand.key.dval = (q.mode == ModeBall) ? '0 : dist_t'(d);
        c.cand.key.nindex = p.slot[i].index;
        c.thr_valid = thresh.valid[p.tag];
        c.thr_key = thresh.key[p.tag];
        if (discard) begin
          continue;
        end
        exp_cands.push_back(c);
      end
    end
    e.write = e.fps && any_change && !discard;
    e.ret.write = e.write;
    e.has_upd = e.write;
    e.upd.page = p.page;
    e.upd.key = best_key;
    e.upd.pos = best_pos;
    evals_expected += e.evals;
    exp_ret.push_back(e);
    exp_retire.push_back(e);
    if (e.has_upd) begin
      exp_upd.push_back(e);
    end
  endfunction

  // monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !clear) begin
      if (dlv_valid && dlv_ready) begin
        model_page(dlv, pages_sent);
        page_open[dlv.tag]++;
        pages_sent <= pages_sent + 1;
        last_progress <= cycle;
      end
      if (track_stalls && dlv_valid && !dlv_ready) begin
        dlv_stalls++;
      end
      if (ret_valid && ret_ready) begin
        exp_page_t e;
        last_progress <= cycle;
        if (exp_ret.size() == 0) begin
          $error("ret without a delivered page");
          errors++;
        end else begin
          e = exp_ret.pop_front();
          if (ret.line != e.ret.line || ret.write != e.ret.write) begin
            $error("ret of page %0d: line %0d write %0b, expected line %0d write %0b", e.seq,
                   ret.line, ret.write, e.ret.line, e.ret.write);
            errors++;
          end else if (e.fps && ret.dval != e.ret.dval) begin
            $error("ret of page %0d: distance record differs", e.seq);
            for (int i = 0; i < Lanes; i++) begin
              if (ret.dval[i] != e.ret.dval[i]) begin
                $display("  lane %0d got %h expected %h", i, ret.dval[i], e.ret.dval[i]);
              end
            end
            errors++;
          end
        end
        rets_seen <= rets_seen + 1;
      end
      if (upd_valid && upd_ready) begin
        exp_page_t e;
        last_progress <= cycle;
        if (exp_upd.size() == 0) begin
          $error("upd without an expected block maximum");
          errors++;
        end else begin
          e = exp_upd.pop_front();
          if (upd != e.upd) begin
            $error("upd of page %0d: page %0d key %h pos %h, expected page %0d key %h pos %h",
                   e.seq, upd.page, upd.key, upd.pos, e.upd.page, e.upd.key, e.upd.pos);
            errors++;
          end
        end
        upds_seen <= upds_seen + 1;
      end
      if (cand_valid && cand_ready) begin
        last_progress <= cycle;
        got_cands.push_back(cand);
        cands_seen <= cands_seen + 1;
      end
      if (retire_valid) begin
        exp_page_t e;
        last_progress <= cycle;
        if (exp_retire.size() == 0) begin
          $error("retire without an open page");
          errors++;
        end else begin
          e = exp_retire.pop_front();
          page_open[e.tag]--;
          if (retire_tag != e.tag) begin
            $error("retire of page %0d: tag %0d, expected %0d", e.seq, retire_tag, e.tag);
            errors++;
          end
          // the ret of this page must have been taken already
          if (exp_ret.size() > 0 && exp_ret[0].seq <= e.seq) begin
            $error("retire of page %0d cands_before its ret", e.seq);
            errors++;
          end
          if (exp_upd.size() > 0 && exp_upd[0].seq <= e.seq) begin
            $error("retire of page %0d cands_before its upd", e.seq);
            errors++;
          end
          retire_cands_seen[e.seq] = got_cands.size();
        end
        retires_seen <= retires_seen + 1;
      end
      evals_seen += evals;
    end
  end

  // ready patterns
  always @(negedge clk) begin
    ret_ready  <= ($urandom_range(99) < ret_percent);
    upd_ready  <= ($urandom_range(99) < upd_percent);
    cand_ready <= ($urandom_range(99) < cand_percent);
  end

  // stimulus
  function automatic coord_t rand_coord(int style, coord_t near);
    coord_t c;
    case (style)
      0: begin
        c.x = XBits'($urandom_range(MaxX));
        c.y = YBits'($urandom_range(MaxY));
        c.z = ZBits'($urandom_range(MaxZ));
      end
      1: begin
        c.x = $urandom_range(1) ? XBits'(MaxX) : '0;
        c.y = $urandom_range(1) ? YBits'(MaxY) : '0;
        c.z = $urandom_range(1) ? ZBits'(MaxZ) : '0;
      end
      default: begin
        int x;
        int y;
        int z;
        x   = int'(near.x) + $urandom_range(64) - 32;
        y   = int'(near.y) + $urandom_range(64) - 32;
        z   = int'(near.z) + $urandom_range(16) - 8;
        c.x = XBits'((x < 0) ? 0 : (x > MaxX) ? MaxX : x);
        c.y = YBits'((y < 0) ? 0 : (y > MaxY) ? MaxY : y);
        c.z = ZBits'((z < 0) ? 0 : (z > MaxZ) ? MaxZ : z);
      end
    endcase
    return c;
  endfunction

  function automatic query_t make_query(tag_t tag, mode_e mode, int style);
    query_t q;
    q.tag = tag;
    q.mode = mode;
    q.center.index = IdxBits'($urandom_range((1 << IdxBits) - 1));
    q.center.pos = rand_coord(style == 2 ? 0 : style, '0);
    q.k = KBits'($urandom_range(1, 64));
    case ($urandom_range(
        4
    ))
      4: q.bound = dist_t'($urandom_range(25, 26));
      0: q.bound = MaxSqDist + 1;
      1: q.bound = dist_t'($urandom_range(1, 5000));
      2: q.bound = dist_t'($urandom());
      default: q.bound = dist_t'($urandom_range(1, 1 << 20));
    endcase
    return q;
  endfunction

  function automatic page_dlv_t make_page(tag_t tag, int style);
    page_dlv_t p;
    query_t q;
    int fill;
    int base;
    longint unsigned d;
    q = queries[tag];
    p.tag = tag;
    p.line = LineBits'($urandom_range((1 << LineBits) - 1));
    p.page = PageBits'($urandom_range((1 << PageBits) - 1));
    case ($urandom_range(
        5
    ))
      0: p.mask = '1;
      1: p.mask = mask_t'($urandom());
      2: p.mask = '0;
      default: begin
        fill   = $urandom_range(1, Lanes);
        p.mask = mask_t'((32'd1 << fill) - 1);
      end
    endcase
    if ($urandom_range(19) == 0) begin
      p.mask = '0;
    end
    base = $urandom_range((1 << IdxBits) - Lanes);
    for (int i = 0; i < Lanes; i++) begin
      p.slot[i].index = IdxBits'(base + i);
      p.slot[i].pos = rand_coord(style, q.center.pos);
      d = sq_dist(p.slot[i].pos, q.center.pos);
      case ($urandom_range(
          9
      ))
        0: p.dval[i] = '1;
        1: p.dval[i] = '0;
        2: p.dval[i] = dist_t'(d + 1);
        3: p.dval[i] = dist_t'(d + 2);
        4: p.dval[i] = dist_t'(d);
        5: p.dval[i] = dist_t'($urandom());
        default: p.dval[i] = ($urandom_range(1) != 0) ? '1 : dist_t'(d + $urandom_range(1, 1000));
      endcase
      // offset (3, 4, 0) puts the point at a squared distance of exactly 25
      if (q.mode == ModeBall && $urandom_range(3) == 0) begin
        p.slot[i].pos   = q.center.pos;
        p.slot[i].pos.x = (q.center.pos.x < 3) ? q.center.pos.x + 3 : q.center.pos.x - 3;
        p.slot[i].pos.y = (q.center.pos.y < 4) ? q.center.pos.y + 4 : q.center.pos.y - 4;
      end
    end
    // duplicate points tie on distance
    if ($urandom_range(3) == 0) begin
      int a;
      int b;
      a = $urandom_range(Lanes - 1);
      b = $urandom_range(Lanes - 1);
      p.slot[b].pos = p.slot[a].pos;
      p.dval[b] = p.dval[a];
    end
    // the center itself sits in the page
    if ($urandom_range(4) == 0) begin
      int c;
      c = $urandom_range(Lanes - 1);
      for (int i = 0; i < Lanes; i++) begin
        p.slot[i].index = IdxBits'((int'(q.center.index) + i - c) & ((1 << IdxBits) - 1));
      end
      p.slot[c].pos = q.center.pos;
    end
    // unfilled slots carry junk
    for (int i = 0; i < Lanes; i++) begin
      if (!p.mask[i] && $urandom_range(1) == 0) begin
        p.slot[i] = point_t'({$urandom(), $urandom()});
      end
    end
    return p;
  endfunction

  task automatic send_query(query_t q);
    @(negedge clk);
    qry_valid = 1'b1;
    qry = q;
    queries[q.tag] = q;
    @(negedge clk);
    qry_valid = 1'b0;
  endtask

  // called at a falling edge, returns at the falling edge after the handshake
  task automatic send_page(page_dlv_t p);
    dlv_valid = 1'b1;
    dlv = p;
    #1;
    while (!dlv_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic wait_idle();
    int start;
    start = cycle;
    @(negedge clk);
    while (busy || exp_retire.size() != 0) begin
      @(negedge clk);
      if (cycle - last_progress > Watchdog) begin
        $error("watchdog: no progress for %0d cycles", Watchdog);
        errors++;
        finish_test();
      end
    end
    repeat (3) @(negedge clk);
  endtask

  // compare the candidate stream of a phase against the model
  task automatic check_cands();
    int g;
    int last_index[int];
    g = 0;
    for (int i = 0; i < exp_cands.size(); i++) begin
      exp_cand_t e;
      logic must_drop;
      logic must_keep;
      e = exp_cands[i];
      must_drop = e.thr_valid && !key_less(e.cand.key, e.thr_key);
      must_keep = !thresh.valid[e.cand.tag] || key_less(e.cand.key, thresh.key[e.cand.tag]);
      if (g < got_cands.size() && got_cands[g] == e.cand && !must_drop) begin
        last_index[e.seq] = g;
        g++;
      end else if (must_keep) begin
        $error("candidate tag %0d key %h of page %0d missing", e.cand.tag, e.cand.key, e.seq);
        errors++;
        break;
      end
    end
    if (g != got_cands.size()) begin
      $error("%0d candidates not explained by the model, first tag %0d key %h",
             got_cands.size() - g, got_cands[g].tag, got_cands[g].key);
      errors++;
    end
    foreach (last_index[seq]) begin
      if (!retire_cands_seen.exists(seq) || retire_cands_seen[seq] < last_index[seq] + 1) begin
        $error("page %0d retired cands_before its candidates were taken", seq);
        errors++;
      end
    end
    exp_cands.delete();
    got_cands.delete();
    retire_cands_seen.delete();
  endtask

  task automatic set_ready(int r, int u, int c);
    ret_percent  = r;
    upd_percent  = u;
    cand_percent = c;
  endtask

  // a run of pages over the current queries
  task automatic run_pages(int count, int style, int gap_percent);
    for (int n = 0; n < count; n++) begin
      tag_t tag;
      tag = tag_t'($urandom_range(Queries - 1));
      while ($urandom_range(
          99
      ) < gap_percent) begin
        dlv_valid = 1'b0;
        @(negedge clk);
      end
      send_page(make_page(tag, style));
    end
    dlv_valid = 1'b0;
  endtask

  task automatic new_queries(mode_e mode, int style, logic mixed);
    for (int t = 0; t < Queries; t++) begin
      mode_e m;
      m = mode;
      if (mixed) begin
        m = mode_e'($urandom_range(2));
      end
      send_query(make_query(tag_t'(t), m, style));
    end
  endtask

  task automatic finish_test();
    if (evals_seen != evals_expected) begin
      $error("evaluation count %0d, expected %0d", evals_seen, evals_expected);
      errors++;
    end
    if (errors == 0 && pages_sent > 0) begin
      $display("pages %0d rets %0d upds %0d retires %0d candidates %0d, first upd after %0d cycles",
               pages_sent, rets_seen, upds_seen, retires_seen, cands_seen, first_upd_latency);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // latency from a lone page to its upd
  task automatic measure_latency();
    int start;
    page_dlv_t p;
    set_ready(100, 100, 100);
    send_query(make_query('0, ModeFps, 0));
    p = make_page('0, 0);
    p.mask = '1;
    p.dval = '1;
    start = cycle;
    send_page(p);
    dlv_valid = 1'b0;
    while (!upd_valid) begin
      @(negedge clk);
    end
    first_upd_latency = cycle - start;
    wait_idle();
    if (first_upd_latency > 12) begin
      $error("block maximum took %0d cycles", first_upd_latency);
      errors++;
    end
  endtask

  // full rate with every output ready
  task automatic measure_rate();
    set_ready(100, 100, 100);
    new_queries(ModeFps, 0, 1'b0);
    track_stalls = 1'b1;
    dlv_stalls   = 0;
    for (int n = 0; n < 200; n++) begin
      send_page(make_page(tag_t'(n % Queries), 0));
    end
    dlv_valid = 1'b0;
    track_stalls = 1'b0;
    wait_idle();
    if (dlv_stalls != 0) begin
      $error("%0d stall cycles at full rate", dlv_stalls);
      errors++;
    end
  endtask

  // directed FPS corner pages
  task automatic directed_pages();
    query_t q;
    page_dlv_t p;
    set_ready(100, 100, 100);
    q = make_query('0, ModeFps, 1);
    q.center.pos = '{z: ZBits'(MaxZ), y: YBits'(MaxY), x: XBits'(MaxX)};
    q.center.index = IdxBits'(1000);
    send_query(q);

    // only the center changes, from one to zero
    p = make_page('0, 0);
    p.mask = '1;
    for (int i = 0; i < Lanes; i++) begin
      p.slot[i].index = IdxBits'(995 + i);
      p.dval[i] = '0;
    end
    p.slot[5].pos = q.center.pos;
    p.dval[5] = dist_t'(1);
    send_page(p);

    // every slot already sampled, and the center sampled too
    p.dval[5] = '0;
    send_page(p);

    // farthest corner gives the largest distance, next to D equal to d + 1 and d + 2
    p = make_page('0, 1);
    p.mask = '1;
    for (int i = 0; i < Lanes; i++) begin
      p.slot[i].index = IdxBits'(2000 + i);
      p.slot[i].pos = '0;
      p.dval[i] = '1;
    end
    p.dval[1] = MaxSqDist + 1;
    p.dval[2] = MaxSqDist + 2;
    p.dval[3] = MaxSqDist;
    send_page(p);

    // two equal largest distances, the lower index must win
    p.dval = '1;
    p.slot[7].pos.z = 1;
    p.slot[9].pos.z = 1;
    for (int i = 0; i < Lanes; i++) begin
      if (i != 7 && i != 9) begin
        p.slot[i].pos = q.center.pos;
      end
    end
    send_page(p);
    dlv_valid = 1'b0;
    wait_idle();
  endtask

  // thresholds equal to candidate keys must drop them
  task automatic threshold_ties();
    query_t q;
    page_dlv_t p;
    set_ready(100, 100, 100);
    for (int t = 0; t < 2; t++) begin
      q = make_query(tag_t'(t), t == 0 ? ModeBall : ModeKnn, 0);
      q.bound = MaxSqDist + 1;
      send_query(q);
    end
    thresh = '0;
    thresh.valid[0] = 1'b1;
    thresh.key[0] = '{dval: '0, nindex: IdxBits'(3008)};
    for (int t = 0; t < 2; t++) begin
      p = make_page(tag_t'(t), 0);
      p.mask = '1;
      for (int i = 0; i < Lanes; i++) begin
        p.slot[i].index = IdxBits'(3000 + i);
      end
      if (t == 1) begin
        thresh.valid[1] = 1'b1;
        thresh.key[1] = '{
            dval: dist_t'(sq_dist(p.slot[4].pos, queries[1].center.pos)),
            nindex: p.slot[4].index
        };
      end
      send_page(p);
    end
    dlv_valid = 1'b0;
    wait_idle();
    check_cands();
    thresh = '0;
  endtask

  task automatic flush_expected();
    exp_ret.delete();
    exp_upd.delete();
    exp_retire.delete();
    exp_cands.delete();
    got_cands.delete();
    retire_cands_seen.delete();
    evals_seen = 0;
    evals_expected = 0;
  endtask

  // reset while pages flow, the port stays closed until reset has ended
  task automatic reset_in_traffic();
    new_queries(ModeFps, 0, 1'b1);
    set_ready(40, 40, 40);
    fork
      run_pages(80, 0, 0);
      begin
        repeat ($urandom_range(20, 60)) @(negedge clk);
        rst_n = 1'b0;
        flush_expected();
        repeat (3) begin
          #1;
          if (dlv_ready || ret_valid || upd_valid || cand_valid || retire_valid || busy) begin
            $error("lanes not quiet in reset");
            errors++;
          end
          @(negedge clk);
        end
        rst_n = 1'b1;
      end
    join
    wait_idle();
    check_cands();
  endtask

  // kNN pages of sixteen candidates stream at one candidate per cycle
  task automatic measure_group_rate();
    int start;
    int cands_before;
    set_ready(100, 100, 100);
    thresh = '0;
    new_queries(ModeKnn, 0, 1'b0);
    cands_before = cands_seen;
    start = cycle;
    for (int n = 0; n < 40; n++) begin
      page_dlv_t p;
      p = make_page(tag_t'(n % Queries), 0);
      p.mask = '1;
      send_page(p);
    end
    dlv_valid = 1'b0;
    wait_idle();
    check_cands();
    if (cands_seen - cands_before != 40 * Lanes || cycle - start > 40 * Lanes + 40) begin
      $error("%0d candidates took %0d cycles", cands_seen - cands_before, cycle - start);
      errors++;
    end
  endtask

  int unsigned seed;
  int pages;

  initial begin
    if (!$value$plusargs("pages=%d", pages)) begin
      pages = 400;
    end
    // a real falling edge, so the asynchronous reset acts from any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    discard = 1'b0;
    qry_valid = 1'b0;
    qry = '0;
    dlv_valid = 1'b0;
    dlv = '0;
    thresh = '0;
    errors = 0;
    pages_sent = 0;
    rets_seen = 0;
    upds_seen = 0;
    retires_seen = 0;
    cands_seen = 0;
    evals_expected = 0;
    evals_seen = 0;
    cycle = 0;
    last_progress = 0;
    track_stalls = 1'b0;
    first_upd_latency = 0;
    for (int t = 0; t < Queries; t++) begin
      page_open[t] = 0;
    end
    set_ready(100, 100, 100);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    measure_latency();
    measure_rate();
    directed_pages();
    threshold_ties();
    measure_group_rate();

    // FPS over each coordinate style and backpressure level
    for (int style = 0; style < 3; style++) begin
      new_queries(ModeFps, style, 1'b0);
      set_ready(100, 100, 100);
      run_pages(pages / 4, style, 0);
      set_ready(60, 40, 100);
      run_pages(pages / 4, style, 20);
      set_ready(10, 90, 100);
      run_pages(pages / 8, style, 0);
      set_ready(90, 5, 100);
      run_pages(pages / 8, style, 0);
      wait_idle();
    end

    // ball and kNN, fixed thresholds
    for (int round = 0; round < 4; round++) begin
      new_queries(round[0] ? ModeKnn : ModeBall, round / 2, 1'b0);
      for (int t = 0; t < Queries; t++) begin
        thresh.valid[t] = $urandom_range(1);
        thresh.key[t]   = '{dval: dist_t'($urandom_range(1 << 24)), nindex: IdxBits'($urandom())};
        if (!round[0]) begin
          thresh.key[t].dval = '0;
        end
      end
      set_ready(100, 100, 100);
      run_pages(pages / 4, round / 2, 0);
      set_ready(50, 100, 30);
      run_pages(pages / 4, round / 2, 10);
      wait_idle();
      check_cands();
    end

    // kNN with thresholds falling while pages flow
    new_queries(ModeKnn, 2, 1'b0);
    thresh = '0;
    set_ready(80, 100, 60);
    fork
      run_pages(pages / 2, 2, 0);
      begin
        repeat (pages / 4) begin
          int t;
          @(negedge clk);
          t = $urandom_range(Queries - 1);
          if (!thresh.valid[t]) begin
            thresh.valid[t] = 1'b1;
            thresh.key[t]   = '{dval: dist_t'(2000), nindex: '1};
          end else if (thresh.key[t].dval > 0) begin
            thresh.key[t].dval = thresh.key[t].dval - dist_t'($urandom_range(thresh.key[t].dval));
          end
        end
      end
    join
    wait_idle();
    check_cands();
    thresh = '0;

    // mixed modes across tags
    new_queries(ModeFps, 0, 1'b1);
    set_ready(70, 70, 70);
    run_pages(pages / 2, 2, 5);
    wait_idle();
    check_cands();

    // discard: every page still returns its line, nothing else leaves
    new_queries(ModeFps, 2, 1'b1);
    discard = 1'b1;
    set_ready(50, 50, 50);
    run_pages(pages / 4, 2, 0);
    wait_idle();
    discard = 1'b0;
    check_cands();

    // clear in mid traffic, then exact again
    new_queries(ModeFps, 0, 1'b1);
    set_ready(30, 30, 30);
    run_pages(20, 0, 0);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    flush_expected();
    repeat (3) @(negedge clk);
    if (busy || ret_valid || upd_valid || cand_valid) begin
      $error("output left after clear");
      errors++;
    end
    new_queries(ModeFps, 1, 1'b0);
    set_ready(80, 80, 80);
    run_pages(pages / 4, 1, 0);
    wait_idle();
    check_cands();

    reset_in_traffic();
    new_queries(ModeKnn, 2, 1'b0);
    set_ready(70, 70, 70);
    run_pages(pages / 4, 2, 0);
    wait_idle();
    check_cands();

    finish_test();
  end

  // a hang anywhere fails the test
  initial begin
    forever begin
      @(negedge clk);
      if (cycle - last_progress > Watchdog) begin
        $error("watchdog: no progress for %0d cycles", Watchdog);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

endmodule
/* verilator coverage_on */
