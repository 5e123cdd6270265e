module tb_ingest;
  import hfps_pkg::*;

  import "DPI-C" function int ref_fp32(
    input  int bits,
    input  int scale,
    input  int origin,
    input  int width,
    output int q
  );
  import "DPI-C" function int ref_int16(
    input  int value,
    input  int origin,
    input  int width,
    output int q
  );
  import "DPI-C" function int float_bits(input real value);

  localparam int AxisIn = 0;
  localparam int AxisOut = 1;
  localparam int AxisNan = 2;
  localparam int BufBeats = 128;
  localparam longint WatchdogCycles = 400_000;

  logic clk;
  logic rst_n;
  logic discard;
  logic cmd_valid;
  logic cmd_ready;
  ingest_cmd_t cmd;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_rsp_valid;
  logic rd_rsp_ready;
  rd_rsp_t rd_rsp;
  logic pt_valid;
  logic pt_ready;
  point_t pt;
  logic ctr_valid;
  logic ctr_ready;
  point_t ctr;
  logic done;
  logic [CountBits-1:0] admitted;
  logic [CountBits-1:0] crop;
  logic [CountBits-1:0] nan;
  logic busy;

  hfps_ingest #(
      .CFG     (CFG),
      .cmd_t   (ingest_cmd_t),
      .point_t (point_t),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .discard_i     (discard),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .pt_valid_o    (pt_valid),
      .pt_ready_i    (pt_ready),
      .pt_o          (pt),
      .ctr_valid_o   (ctr_valid),
      .ctr_ready_i   (ctr_ready),
      .ctr_o         (ctr),
      .done_o        (done),
      .admitted_o    (admitted),
      .crop_o        (crop),
      .nan_o         (nan),
      .busy_o        (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int errors;
  longint cycle;

  task automatic fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endtask

  // memory, by 32-bit word address
  logic [31:0] mem_words[longint];

  // responder knobs
  int req_ready_pct;
  int rsp_valid_pct;
  int latency_min;
  int latency_max;
  int sink_ready_pct;
  int error_pct;

  typedef struct {
    longint addr;
    int     beats;
    longint due;
  } burst_t;

  burst_t bursts[$];
  int beat_in_burst;
  longint beats_requested;
  longint beats_returned;
  longint expect_addr;
  longint expect_beats;
  bit in_discard;
  bit count_rises;
  int req_rises_in_discard;
  logic req_valid_prev;

  function automatic logic [DataBits-1:0] beat_data(input longint addr);
    logic [DataBits-1:0] data;
    for (int w = 0; w < DataBits / 32; w++) begin
      longint word_addr = (addr >> 2) + w;
      data[32*w+:32] = mem_words.exists(word_addr) ? mem_words[word_addr] : $urandom();
    end
    return data;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp <= '0;
      beat_in_burst  = 0;
      req_valid_prev = 1'b0;
      bursts.delete();
    end else begin
      // request channel
      if (rd_req_valid && !req_valid_prev && count_rises) begin
        req_rises_in_discard++;
      end
      req_valid_prev = rd_req_valid && !rd_req_ready;
      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        longint addr;
        int beats;
        addr  = longint'(rd_req.addr);
        beats = int'(rd_req.len) + 1;
        if (rd_req.id != '0) fail($sformatf("read id %0d", rd_req.id));
        if (addr[4:0] != 0) fail($sformatf("unaligned read %h", addr));
        if ((addr >> 12) != ((addr + 32 * beats - 1) >> 12)) begin
          fail($sformatf("burst at %h of %0d beats crosses 4 KiB", addr, beats));
        end
        if (!in_discard && addr != expect_addr) begin
          fail($sformatf("read at %h, expected %h", addr, expect_addr));
        end
        expect_addr = addr + 32 * beats;
        beats_requested += beats;
        if (!in_discard && beats_requested > expect_beats) begin
          fail($sformatf("%0d beats requested, only %0d needed", beats_requested, expect_beats));
        end
        if (beats_requested - beats_returned > BufBeats) begin
          fail("more beats outstanding than the buffer holds");
        end
        b.addr  = addr;
        b.beats = beats;
        b.due   = cycle + latency_min + $urandom_range(latency_max - latency_min);
        if (bursts.size() != 0 && b.due < bursts[$].due) b.due = bursts[$].due;
        bursts.push_back(b);
      end
      rd_req_ready <= ($urandom_range(99) < req_ready_pct);

      // response channel
      if (rd_rsp_valid) begin
        if (!rd_rsp_ready) fail("read beat not taken at once");
        beats_returned++;
      end
      if (bursts.size() != 0 && bursts[0].due <= cycle && $urandom_range(99) < rsp_valid_pct) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp.data <= beat_data(bursts[0].addr + 32 * beat_in_burst);
        rd_rsp.id <= '0;
        // an error beat still carries data, and the unit keeps consuming
        rd_rsp.resp <= ($urandom_range(99) < error_pct) ? RespSlvErr : RespOkay;
        rd_rsp.last <= (beat_in_burst == bursts[0].beats - 1);
        beat_in_burst++;
        if (beat_in_burst == bursts[0].beats) begin
          beat_in_burst = 0;
          void'(bursts.pop_front());
        end
      end else begin
        rd_rsp_valid <= 1'b0;
        rd_rsp <= '0;
      end
    end
  end

  // expected output
  point_t exp_q[$];
  int exp_admitted;
  int exp_crop;
  int exp_nan;
  bit exp_readback;
  int done_count;
  longint last_take_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_ready  <= 1'b0;
      ctr_ready <= 1'b0;
      done_count = 0;
    end else begin
      if (pt_valid && pt_ready && !in_discard) begin
        if (exp_readback) fail("point on pt during readback");
        else if (exp_q.size() == 0) fail($sformatf("unexpected point %p", pt));
        else begin
          point_t want;
          want = exp_q.pop_front();
          if (pt !== want) fail($sformatf("point %p, expected %p", pt, want));
        end
        last_take_cycle = cycle;
      end
      if (ctr_valid && ctr_ready && !in_discard) begin
        if (!exp_readback) fail("point on ctr outside readback");
        else if (exp_q.size() == 0) fail($sformatf("unexpected point %p", ctr));
        else begin
          point_t want;
          want = exp_q.pop_front();
          if (ctr !== want) fail($sformatf("point %p, expected %p", ctr, want));
        end
        last_take_cycle = cycle;
      end
      if (done) begin
        done_count++;
        if (exp_q.size() != 0) fail($sformatf("done with %0d points missing", exp_q.size()));
        if (admitted != CountBits'(exp_admitted)) begin
          fail($sformatf("admitted %0d, expected %0d", admitted, exp_admitted));
        end
        if (crop != CountBits'(exp_crop)) fail($sformatf("crop %0d, expected %0d", crop, exp_crop));
        if (nan != CountBits'(exp_nan)) fail($sformatf("nan %0d, expected %0d", nan, exp_nan));
      end
      pt_ready  <= ($urandom_range(99) < sink_ready_pct);
      ctr_ready <= ($urandom_range(99) < sink_ready_pct);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: no progress after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // record generation
  typedef struct {
    int x;
    int y;
    int z;
  } record_t;

  record_t records[$];

  function automatic int origin_of(input ingest_cmd_t c, input int axis);
    case (axis)
      0: return int'(c.ox);
      1: return int'(c.oy);
      default: return int'(c.oz);
    endcase
  endfunction

  function automatic int width_of(input int axis);
    return (axis == 2) ? ZBits : XBits;
  endfunction

  // a value whose scaled form lands near an interesting integer
  function automatic int fp32_value(input int scale, input int origin, input int width,
                                    input int mode);
    real target;
    real frac;
    int  pick;
    case (mode)
      0: begin
        target = real'(origin + $urandom_range((1 << width) - 1));
        pick   = $urandom_range(7);
        case (pick)
          0: frac = 0.0;
          1: frac = 0.5;
          2: frac = -0.5;
          3: frac = 0.25;
          4: frac = 0.75;
          5: frac = 0.4999;
          6: frac = -0.4999;
          default: frac = real'($urandom_range(1000)) / 1000.0;
        endcase
        return float_bits((target + frac) * (2.0 ** (-scale)));
      end
      1: begin
        // crop edges at both ends of the range
        pick = $urandom_range(3);
        case (pick)
          0: target = real'(origin) - 1.0;
          1: target = real'(origin);
          2: target = real'(origin) + real'((1 << width) - 1);
          default: target = real'(origin) + real'(1 << width);
        endcase
        pick = $urandom_range(4);
        case (pick)
          0: frac = 0.0;
          1: frac = 0.5;
          2: frac = -0.5;
          3: frac = 0.4999;
          default: frac = -0.4999;
        endcase
        return float_bits((target + frac) * (2.0 ** (-scale)));
      end
      2: begin
        pick = $urandom_range(13);
        case (pick)
          0: return 32'h7FC0_0000;
          1: return 32'h7F80_0001;
          2: return 32'hFFC0_0000;
          3: return 32'h7F80_0000;
          4: return 32'hFF80_0000;
          5: return 32'h8000_0000;
          6: return 32'h0000_0000;
          7: return 32'h0000_0001;
          8: return 32'h807F_FFFF;
          9: return 32'h007F_FFFF;
          10: return 32'h7F7F_FFFF;
          11: return 32'hFF7F_FFFF;
          12: return 32'h4B00_0001;
          default: return 32'h3F00_0000;
        endcase
      end
      default: return $urandom();
    endcase
  endfunction

  function automatic int int16_value(input int origin, input int width, input int mode);
    int value;
    case (mode)
      0: value = origin + $urandom_range((1 << width) - 1);
      1: begin
        case ($urandom_range(
            3
        ))
          0: value = origin - 1;
          1: value = origin;
          2: value = origin + (1 << width) - 1;
          default: value = origin + (1 << width);
        endcase
      end
      default: value = $urandom_range(16'hFFFF);
    endcase
    return value & 16'hFFFF;
  endfunction

  function automatic void make_records(input ingest_cmd_t c, input int mix);
    records.delete();
    for (int i = 0; i < int'(c.count); i++) begin
      record_t r;
      int v[3];
      for (int axis = 0; axis < 3; axis++) begin
        int mode;
        int roll = $urandom_range(99);
        // mix 0 mostly admits, mix 1 stresses edges and specials
        if (mix == 0) mode = (roll < 90) ? 0 : (roll < 95) ? 1 : (roll < 98) ? 2 : 3;
        else mode = (roll < 40) ? 0 : (roll < 70) ? 1 : (roll < 90) ? 2 : 3;
        if (c.format == FmtInt16) begin
          v[axis] = int16_value(origin_of(c, axis), width_of(axis), mode);
        end else begin
          v[axis] = fp32_value(int'(c.scale), origin_of(c, axis), width_of(axis), mode);
        end
      end
      r.x = v[0];
      r.y = v[1];
      r.z = v[2];
      records.push_back(r);
    end
  endfunction

  function automatic void load_memory(input ingest_cmd_t c);
    longint base = longint'(c.addr);
    mem_words.delete();
    for (int i = 0; i < records.size(); i++) begin
      if (c.format == FmtInt16) begin
        longint word = (base >> 2) + 2 * i;
        mem_words[word]   = {records[i].y[15:0], records[i].x[15:0]};
        mem_words[word+1] = {16'hABCD, records[i].z[15:0]};
      end else begin
        longint word = (base >> 2) + 4 * i;
        mem_words[word]   = records[i].x;
        mem_words[word+1] = records[i].y;
        mem_words[word+2] = records[i].z;
        mem_words[word+3] = $urandom();
      end
    end
  endfunction

  function automatic void make_expected(input ingest_cmd_t c);
    exp_q.delete();
    exp_admitted = 0;
    exp_crop = 0;
    exp_nan = 0;
    exp_readback = c.readback;
    for (int i = 0; i < records.size(); i++) begin
      int v[3];
      int q[3];
      int cls[3];
      point_t p;
      v[0] = records[i].x;
      v[1] = records[i].y;
      v[2] = records[i].z;
      for (int axis = 0; axis < 3; axis++) begin
        if (c.format == FmtInt16) begin
          cls[axis] = ref_int16(v[axis], origin_of(c, axis), width_of(axis), q[axis]);
        end else begin
          cls[axis] = ref_fp32(v[axis], int'(c.scale), origin_of(c, axis), width_of(axis), q[axis]);
        end
      end
      if (cls[0] == AxisNan || cls[1] == AxisNan || cls[2] == AxisNan) begin
        exp_nan++;
      end else if (cls[0] == AxisOut || cls[1] == AxisOut || cls[2] == AxisOut) begin
        exp_crop++;
      end else begin
        p.index = IdxBits'(i);
        p.pos.x = XBits'(q[0]);
        p.pos.y = YBits'(q[1]);
        p.pos.z = ZBits'(q[2]);
        exp_q.push_back(p);
        exp_admitted++;
      end
    end
  endfunction

  function automatic ingest_cmd_t new_cmd(input longint addr, input int count, input fmt_e format,
                                          input int scale, input int ox, input int oy, input int oz,
                                          input bit readback);
    ingest_cmd_t c;
    c.addr = AddrBits'(addr);
    c.count = CountBits'(count);
    c.format = format;
    c.scale = 8'(scale);
    c.ox = 16'(ox);
    c.oy = 16'(oy);
    c.oz = 16'(oz);
    c.readback = readback;
    return c;
  endfunction

  task automatic send_cmd(input ingest_cmd_t c);
    int per_beat = (c.format == FmtInt16) ? 4 : 2;
    expect_addr = longint'(c.addr);
    expect_beats = (int'(c.count) + per_beat - 1) / per_beat;
    beats_requested = 0;
    beats_returned = 0;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd <= c;
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 1'b0;
    cmd <= '0;
  endtask

  task automatic run_cmd(input ingest_cmd_t c, input int mix);
    int done_before = done_count;
    longint start = cycle;
    make_records(c, mix);
    load_memory(c);
    make_expected(c);
    send_cmd(c);
    while (done_count == done_before) @(posedge clk);
    repeat (3) @(posedge clk);
    if (done_count != done_before + 1) fail("done pulsed more than once");
    if (beats_requested != expect_beats) begin
      fail($sformatf("%0d beats requested, expected %0d", beats_requested, expect_beats));
    end
    if (busy) fail("busy after done");
    $display(
        "%0t: %s N=%0d scale=%0d origin=(%0d,%0d,%0d): %0d admitted, %0d crop, %0d nan, %0d cycles",
        $time, (c.format == FmtInt16) ? "int16" : "fp32", c.count, c.scale, c.ox, c.oy, c.oz,
        exp_admitted, exp_crop, exp_nan, cycle - start);
  endtask

  // reset with bursts in flight; the memory side is reset with the unit
  task automatic run_reset(input ingest_cmd_t c, input int after_points);
    make_records(c, 0);
    load_memory(c);
    make_expected(c);
    send_cmd(c);
    while (exp_q.size() > exp_admitted - after_points) @(posedge clk);
    in_discard = 1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    in_discard = 0;
    exp_q.delete();
    if (busy || pt_valid || rd_req_valid || done) fail("state left after reset");
    if (!cmd_ready) fail("command not ready after reset");
    $display("%0t: reset after %0d points", $time, after_points);
  endtask

  task automatic run_discard(input ingest_cmd_t c, input int after_points);
    int hold;
    make_records(c, 0);
    load_memory(c);
    make_expected(c);
    send_cmd(c);
    while (exp_q.size() > exp_admitted - after_points) @(posedge clk);
    discard <= 1'b1;
    in_discard = 1;
    repeat (2) @(posedge clk);
    req_rises_in_discard = 0;
    count_rises = 1;
    hold = 0;
    while (busy || bursts.size() != 0 || hold < 20) begin
      if (pt_valid || ctr_valid) fail("point offered under discard");
      if (!busy) hold++;
      if (!busy && bursts.size() != 0) fail("busy fell with beats outstanding");
      @(posedge clk);
    end
    count_rises = 0;
    if (req_rises_in_discard != 0) fail("new read request under discard");
    if (beats_requested != beats_returned) fail("beats lost under discard");
    discard <= 1'b0;
    @(posedge clk);
    in_discard = 0;
    exp_q.delete();
    repeat (5) @(posedge clk);
    if (busy || pt_valid || done) fail("activity after discard");
    $display("%0t: discard after %0d points, %0d of %0d beats requested", $time, after_points,
             beats_requested, expect_beats);
  endtask

  initial begin
    int seed;
    bit perf;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    discard = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    in_discard = 0;
    count_rises = 0;
    req_ready_pct = 70;
    rsp_valid_pct = 80;
    latency_min = 5;
    latency_max = 60;
    sink_ready_pct = 75;
    error_pct = 0;
    perf = $test$plusargs("perf");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (perf) begin
      longint start;
      longint cycles;
      ingest_cmd_t c;
      req_ready_pct = 100;
      rsp_valid_pct = 100;
      latency_min = 100;
      latency_max = 100;
      sink_ready_pct = 100;
      c = new_cmd(40'h10_0000_0000, 8192, FmtFp32, 0, 0, 0, 0, 1'b0);
      start = cycle;
      run_cmd(c, 0);
      cycles = cycle - start;
      if (cycles > 8192 + 300) fail($sformatf("8192 fp32 records took %0d cycles", cycles));
      c = new_cmd(40'h20_0000_0F00, 8192, FmtInt16, 0, -100, -200, -300, 1'b0);
      start = cycle;
      run_cmd(c, 0);
      cycles = cycle - start;
      if (cycles > 8192 + 300) fail($sformatf("8192 int16 records took %0d cycles", cycles));
    end else begin
      // directed corners first
      run_cmd(new_cmd(40'h00_0000_0000, 0, FmtFp32, 0, 0, 0, 0, 1'b0), 0);
      run_cmd(new_cmd(40'h00_0000_0100, 1, FmtFp32, 0, 0, 0, 0, 1'b0), 0);
      run_cmd(new_cmd(40'h00_0001_0F00, 3, FmtFp32, 0, 0, 0, 0, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0002_0000, 401, FmtFp32, 0, 0, 0, 0, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0003_0E00, 777, FmtFp32, 8, -1234, 567, -89, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0004_0000, 300, FmtFp32, 127, 0, 0, 0, 1'b0), 0);
      run_cmd(new_cmd(40'h00_0004_8000, 300, FmtFp32, -128, 0, 0, 0, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0005_0000, 300, FmtFp32, 0, -32768, -32768, -32768, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0005_8000, 300, FmtFp32, 0, 32767, 0, 30720, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0006_0100, 500, FmtFp32, -7, 0, -32768, 30720, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0007_0000, 1, FmtInt16, 0, 0, 0, 0, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0007_1000, 2, FmtInt16, 0, 0, 0, 0, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0007_2000, 3, FmtInt16, 0, -5, 7, -11, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0008_0F00, 1001, FmtInt16, 0, -32768, 32767, -32768, 1'b0), 1);
      run_cmd(new_cmd(40'h00_0009_0000, 130, FmtInt16, 0, -300, -400, 1000, 1'b1), 0);

      // slow sink and bursty memory
      sink_ready_pct = 20;
      rsp_valid_pct  = 40;
      run_cmd(new_cmd(40'h00_000A_0000, 600, FmtFp32, 2, -100, -100, -100, 1'b0), 0);
      run_cmd(new_cmd(40'h00_000B_0700, 603, FmtInt16, 0, 0, 0, 0, 1'b1), 0);
      sink_ready_pct = 75;
      rsp_valid_pct  = 80;

      // discard mid-stream, then a clean command
      run_discard(new_cmd(40'h00_000C_0000, 3000, FmtFp32, 0, 0, 0, 0, 1'b0), 100);
      run_cmd(new_cmd(40'h00_000D_0000, 500, FmtFp32, 1, -10, -10, -10, 1'b0), 0);
      sink_ready_pct = 5;
      run_discard(new_cmd(40'h00_000E_0000, 2000, FmtInt16, 0, 0, 0, 0, 1'b0), 3);
      sink_ready_pct = 75;
      run_cmd(new_cmd(40'h00_000F_0000, 257, FmtInt16, 0, 0, 0, 0, 1'b0), 1);

      // error responses and a reset under traffic
      error_pct = 5;
      run_cmd(new_cmd(40'h00_0010_0000, 700, FmtFp32, 3, -50, -60, -70, 1'b0), 0);
      error_pct = 0;
      run_reset(new_cmd(40'h00_0011_0000, 2000, FmtFp32, 0, 0, 0, 0, 1'b0), 40);
      run_cmd(new_cmd(40'h00_0012_0000, 333, FmtFp32, -2, 0, 0, 0, 1'b0), 0);

      // random commands
      for (int n = 0; n < 6; n++) begin
        fmt_e format;
        longint addr;
        int count;
        int scale;
        format = ($urandom_range(1) == 0) ? FmtFp32 : FmtInt16;
        addr   = (longint'($urandom_range(16'hFFFF)) << 8) | (longint'($urandom_range(255)) << 32);
        count  = $urandom_range(1, 1500);
        scale  = $urandom_range(24) - 12;
        run_cmd(new_cmd(
                addr,
                count,
                format,
                scale,
                -int'($urandom_range(
                    32768
                )),
                -int'($urandom_range(
                    32768
                )),
                int'($urandom_range(
                    63488
                )) - 32768,
                1'(($urandom_range(
                    3) == 0))
                ), $urandom_range(1));
      end
    end

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
