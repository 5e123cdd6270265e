/* verilator coverage_off */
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
  localparam int Bld = 0;
  localparam int Rbk = 1;
  localparam int Contexts = 2;
  localparam int BufBeats[Contexts] = '{128, 64};
  localparam longint WatchdogCycles = 600_000;

  logic clk;
  logic rst_n;
  logic [Contexts-1:0] discard;
  logic [Contexts-1:0] cmd_valid;
  logic [Contexts-1:0] cmd_ready;
  ingest_cmd_t cmd[Contexts];
  logic [Contexts-1:0] rd_req_valid;
  logic [Contexts-1:0] rd_req_ready;
  rd_req_t rd_req[Contexts];
  logic [Contexts-1:0] rd_rsp_valid;
  logic [Contexts-1:0] rd_rsp_ready;
  rd_rsp_t rd_rsp;
  logic [Contexts-1:0] out_valid;
  logic [Contexts-1:0] out_ready;
  point_t out_point[Contexts];
  logic done;
  logic [CountBits-1:0] admitted;
  logic [CountBits-1:0] crop;
  logic [CountBits-1:0] nan;
  logic [Contexts-1:0] ctx_busy;
  logic busy;

  hfps_ingest #(
      .CFG     (CFG),
      .cmd_t   (ingest_cmd_t),
      .point_t (point_t),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .bld_discard_i     (discard[Bld]),
      .rbk_discard_i     (discard[Rbk]),
      .cmd_valid_i       (cmd_valid[Bld]),
      .cmd_ready_o       (cmd_ready[Bld]),
      .cmd_i             (cmd[Bld]),
      .rd_req_valid_o    (rd_req_valid[Bld]),
      .rd_req_ready_i    (rd_req_ready[Bld]),
      .rd_req_o          (rd_req[Bld]),
      .rd_rsp_valid_i    (rd_rsp_valid[Bld]),
      .rd_rsp_ready_o    (rd_rsp_ready[Bld]),
      .pt_valid_o        (out_valid[Bld]),
      .pt_ready_i        (out_ready[Bld]),
      .pt_o              (out_point[Bld]),
      .done_o            (done),
      .admitted_o        (admitted),
      .crop_o            (crop),
      .nan_o             (nan),
      .rbk_cmd_valid_i   (cmd_valid[Rbk]),
      .rbk_cmd_ready_o   (cmd_ready[Rbk]),
      .rbk_cmd_i         (cmd[Rbk]),
      .rbk_rd_req_valid_o(rd_req_valid[Rbk]),
      .rbk_rd_req_ready_i(rd_req_ready[Rbk]),
      .rbk_rd_req_o      (rd_req[Rbk]),
      .rbk_rd_rsp_valid_i(rd_rsp_valid[Rbk]),
      .rbk_rd_rsp_ready_o(rd_rsp_ready[Rbk]),
      .ctr_valid_o       (out_valid[Rbk]),
      .ctr_ready_i       (out_ready[Rbk]),
      .ctr_o             (out_point[Rbk]),
      .rd_rsp_i          (rd_rsp),
      .bld_busy_o        (ctx_busy[Bld]),
      .rbk_busy_o        (ctx_busy[Rbk]),
      .busy_o            (busy)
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

  function automatic string ctx_name(input int ctx);
    return (ctx == Bld) ? "build" : "readback";
  endfunction

  // memory, by 32-bit word address
  logic [31:0] mem_words[longint];

  // responder knobs
  int req_ready_pct;
  int rsp_valid_pct;
  int latency_min;
  int latency_max;
  int sink_ready_pct[Contexts];
  int error_pct;

  typedef struct {
    longint addr;
    int     beats;
    longint due;
  } burst_t;

  // per context: bursts owed, and what the requests must look like
  burst_t bursts[Contexts][$];
  int beat_in_burst[Contexts];
  longint beats_requested[Contexts];
  longint beats_returned[Contexts];
  longint expect_addr[Contexts];
  longint expect_beats[Contexts];
  bit in_discard[Contexts];
  bit count_rises[Contexts];
  int req_rises_in_discard[Contexts];
  logic req_valid_prev[Contexts];

  function automatic logic [DataBits-1:0] beat_data(input longint addr);
    logic [DataBits-1:0] data;
    for (int w = 0; w < DataBits / 32; w++) begin
      longint word_addr = (addr >> 2) + w;
      data[32*w+:32] = mem_words.exists(word_addr) ? mem_words[word_addr] : $urandom();
    end
    return data;
  endfunction

  task automatic take_request(input int ctx);
    burst_t b;
    longint addr;
    int beats;
    addr  = longint'(rd_req[ctx].addr);
    beats = int'(rd_req[ctx].len) + 1;
    if (rd_req[ctx].id != '0) fail($sformatf("%s read id %0d", ctx_name(ctx), rd_req[ctx].id));
    if (addr[4:0] != 0) fail($sformatf("%s unaligned read %h", ctx_name(ctx), addr));
    if ((addr >> 12) != ((addr + 32 * beats - 1) >> 12)) begin
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", ctx_name(ctx), addr, beats));
    end
    if (!in_discard[ctx] && addr != expect_addr[ctx]) begin
      fail($sformatf("%s read at %h, expected %h", ctx_name(ctx), addr, expect_addr[ctx]));
    end
    expect_addr[ctx] = addr + 32 * beats;
    beats_requested[ctx] += beats;
    if (!in_discard[ctx] && beats_requested[ctx] > expect_beats[ctx]) begin
      fail($sformatf(
           "%s: %0d beats requested, only %0d needed",
           ctx_name(
               ctx
           ),
           beats_requested[ctx],
           expect_beats[ctx]
           ));
    end
    if (beats_requested[ctx] - beats_returned[ctx] > BufBeats[ctx]) begin
      fail($sformatf("%s: more beats outstanding than the buffer holds", ctx_name(ctx)));
    end
    b.addr  = addr;
    b.beats = beats;
    b.due   = cycle + latency_min + $urandom_range(latency_max - latency_min);
    if (bursts[ctx].size() != 0 && b.due < bursts[ctx][$].due) b.due = bursts[ctx][$].due;
    bursts[ctx].push_back(b);
  endtask

  // one response channel shared by both contexts, one beat a cycle, beats of the two
  // contexts interleaved at random
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= '0;
      rd_rsp_valid <= '0;
      rd_rsp <= '0;
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        beat_in_burst[ctx]  = 0;
        req_valid_prev[ctx] = 1'b0;
        bursts[ctx].delete();
      end
    end else begin
      int ready_ctx[$];
      ready_ctx.delete();
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        if (rd_req_valid[ctx] && !req_valid_prev[ctx] && count_rises[ctx]) begin
          req_rises_in_discard[ctx]++;
        end
        req_valid_prev[ctx] = rd_req_valid[ctx] && !rd_req_ready[ctx];
        if (rd_req_valid[ctx] && rd_req_ready[ctx]) take_request(ctx);
        rd_req_ready[ctx] <= ($urandom_range(99) < req_ready_pct);

        if (rd_rsp_valid[ctx]) begin
          if (!rd_rsp_ready[ctx]) fail($sformatf("%s read beat not taken at once", ctx_name(ctx)));
          beats_returned[ctx]++;
        end
        if (bursts[ctx].size() != 0 && bursts[ctx][0].due <= cycle) ready_ctx.push_back(ctx);
      end

      if (ready_ctx.size() != 0 && $urandom_range(99) < rsp_valid_pct) begin
        int ctx;
        ctx = ready_ctx[$urandom_range(ready_ctx.size()-1)];
        rd_rsp_valid <= Contexts'(1) << ctx;
        rd_rsp.data <= beat_data(bursts[ctx][0].addr + 32 * beat_in_burst[ctx]);
        rd_rsp.id <= '0;
        // an error beat still carries data, and the unit keeps consuming
        rd_rsp.resp <= ($urandom_range(99) < error_pct) ? RespSlvErr : RespOkay;
        rd_rsp.last <= (beat_in_burst[ctx] == bursts[ctx][0].beats - 1);
        beat_in_burst[ctx]++;
        if (beat_in_burst[ctx] == bursts[ctx][0].beats) begin
          beat_in_burst[ctx] = 0;
          void'(bursts[ctx].pop_front());
        end
      end else begin
        rd_rsp_valid <= '0;
        rd_rsp <= '0;
      end
    end
  end

  // expected output of each context
  point_t exp_q[Contexts][$];
  int exp_admitted;
  int exp_crop;
  int exp_nan;
  int done_count;
  longint taken[Contexts];
  longint stalled[Contexts];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= '0;
      done_count = 0;
    end else begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        if (out_valid[ctx] && out_ready[ctx] && !in_discard[ctx]) begin
          if (exp_q[ctx].size() == 0) begin
            fail($sformatf("unexpected %s point %p", ctx_name(ctx), out_point[ctx]));
          end else begin
            point_t want;
            want = exp_q[ctx].pop_front();
            if (out_point[ctx] !== want) begin
              fail($sformatf("%s point %p, expected %p", ctx_name(ctx), out_point[ctx], want));
            end
          end
          taken[ctx]++;
        end
        if (out_valid[ctx] && !out_ready[ctx]) stalled[ctx]++;
        out_ready[ctx] <= ($urandom_range(99) < sink_ready_pct[ctx]);
      end
      if (done) begin
        done_count++;
        if (exp_q[Bld].size() != 0) begin
          fail($sformatf("done with %0d points missing", exp_q[Bld].size()));
        end
        if (admitted != CountBits'(exp_admitted)) begin
          fail($sformatf("admitted %0d, expected %0d", admitted, exp_admitted));
        end
        if (crop != CountBits'(exp_crop)) fail($sformatf("crop %0d, expected %0d", crop, exp_crop));
        if (nan != CountBits'(exp_nan)) fail($sformatf("nan %0d, expected %0d", nan, exp_nan));
      end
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

  record_t records[Contexts][$];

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

  function automatic void make_records(input int ctx, input ingest_cmd_t c, input int mix);
    records[ctx].delete();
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
      records[ctx].push_back(r);
    end
  endfunction

  function automatic void load_memory(input int ctx, input ingest_cmd_t c);
    longint base = longint'(c.addr);
    for (int i = 0; i < records[ctx].size(); i++) begin
      if (c.format == FmtInt16) begin
        longint word = (base >> 2) + 2 * i;
        mem_words[word]   = {records[ctx][i].y[15:0], records[ctx][i].x[15:0]};
        mem_words[word+1] = {16'hABCD, records[ctx][i].z[15:0]};
      end else begin
        longint word = (base >> 2) + 4 * i;
        mem_words[word]   = records[ctx][i].x;
        mem_words[word+1] = records[ctx][i].y;
        mem_words[word+2] = records[ctx][i].z;
        mem_words[word+3] = $urandom();
      end
    end
  endfunction

  // the readback context admits like the build context and keeps no counts
  function automatic void make_expected(input int ctx, input ingest_cmd_t c);
    exp_q[ctx].delete();
    if (ctx == Bld) begin
      exp_admitted = 0;
      exp_crop = 0;
      exp_nan = 0;
    end
    for (int i = 0; i < records[ctx].size(); i++) begin
      int v[3];
      int q[3];
      int cls[3];
      point_t p;
      v[0] = records[ctx][i].x;
      v[1] = records[ctx][i].y;
      v[2] = records[ctx][i].z;
      for (int axis = 0; axis < 3; axis++) begin
        if (c.format == FmtInt16) begin
          cls[axis] = ref_int16(v[axis], origin_of(c, axis), width_of(axis), q[axis]);
        end else begin
          cls[axis] = ref_fp32(v[axis], int'(c.scale), origin_of(c, axis), width_of(axis), q[axis]);
        end
      end
      if (cls[0] == AxisNan || cls[1] == AxisNan || cls[2] == AxisNan) begin
        if (ctx == Bld) exp_nan++;
      end else if (cls[0] == AxisOut || cls[1] == AxisOut || cls[2] == AxisOut) begin
        if (ctx == Bld) exp_crop++;
      end else begin
        p.index = IdxBits'(i);
        p.pos.x = XBits'(q[0]);
        p.pos.y = YBits'(q[1]);
        p.pos.z = ZBits'(q[2]);
        exp_q[ctx].push_back(p);
        if (ctx == Bld) exp_admitted++;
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

  // readback commands are int16 at scale 0
  function automatic ingest_cmd_t new_rbk(input longint addr, input int count, input int ox,
                                          input int oy, input int oz);
    return new_cmd(addr, count, FmtInt16, 0, ox, oy, oz, 1'b1);
  endfunction

  function automatic int ctx_of(input ingest_cmd_t c);
    return c.readback ? Rbk : Bld;
  endfunction

  function automatic void prepare(input int ctx, input ingest_cmd_t c, input int mix);
    make_records(ctx, c, mix);
    load_memory(ctx, c);
    make_expected(ctx, c);
  endfunction

  task automatic send_cmd(input int ctx, input ingest_cmd_t c);
    int per_beat = (c.format == FmtInt16) ? 4 : 2;
    expect_addr[ctx] = longint'(c.addr);
    expect_beats[ctx] = (int'(c.count) + per_beat - 1) / per_beat;
    beats_requested[ctx] = 0;
    beats_returned[ctx] = 0;
    @(posedge clk);
    cmd_valid[ctx] <= 1'b1;
    cmd[ctx] <= c;
    do @(posedge clk); while (!cmd_ready[ctx]);
    cmd_valid[ctx] <= 1'b0;
    cmd[ctx] <= '0;
  endtask

  // a command ends with done on the build context and with busy low on the readback context
  task automatic wait_end(input int ctx, input int done_before);
    if (ctx == Bld) begin
      while (done_count == done_before) @(posedge clk);
    end else begin
      @(posedge clk);
      while (ctx_busy[Rbk] || exp_q[Rbk].size() != 0) @(posedge clk);
    end
    repeat (3) @(posedge clk);
    if (ctx == Bld && done_count != done_before + 1) fail("done pulsed more than once");
    if (beats_requested[ctx] != expect_beats[ctx]) begin
      fail($sformatf(
           "%s: %0d beats requested, expected %0d",
           ctx_name(
               ctx
           ),
           beats_requested[ctx],
           expect_beats[ctx]
           ));
    end
    if (exp_q[ctx].size() != 0) begin
      fail($sformatf("%s: %0d points never delivered", ctx_name(ctx), exp_q[ctx].size()));
    end
    if (ctx_busy[ctx]) fail($sformatf("%s busy after its end", ctx_name(ctx)));
  endtask

  task automatic run_cmd(input ingest_cmd_t c, input int mix);
    int ctx = ctx_of(c);
    int done_before = done_count;
    longint start = cycle;
    int admitted_count;
    prepare(ctx, c, mix);
    admitted_count = exp_q[ctx].size();
    send_cmd(ctx, c);
    wait_end(ctx, done_before);
    if (busy) fail("busy after the end of a command");
    $display("%0t: %s %s N=%0d scale=%0d origin=(%0d,%0d,%0d): %0d admitted, %0d cycles", $time,
             ctx_name(ctx), (c.format == FmtInt16) ? "int16" : "fp32", c.count, c.scale, c.ox,
             c.oy, c.oz, admitted_count, cycle - start);
  endtask

  // reset with bursts in flight; the memory side is reset with the unit
  task automatic run_reset(input ingest_cmd_t c, input int after_points);
    prepare(Bld, c, 0);
    send_cmd(Bld, c);
    while (exp_q[Bld].size() > exp_admitted - after_points) @(posedge clk);
    in_discard = '{1, 1};
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    in_discard = '{0, 0};
    exp_q[Bld].delete();
    if (busy || out_valid != '0 || rd_req_valid != '0 || done) fail("state left after reset");
    if (cmd_ready != '1) fail("command not ready after reset");
    $display("%0t: reset after %0d points", $time, after_points);
  endtask

  function automatic bit loading_request(input int ctx);
    return (ctx == Bld) ? dut.u_fetch.req_load : dut.u_rbk.u_fetch.req_load;
  endfunction

  // discard one context after some of its points; the other context keeps running
  task automatic discard_ctx(input int ctx, input int after_points, input bit at_request = 1'b0);
    int hold;
    int waited;
    int left = exp_q[ctx].size() - after_points;
    while (exp_q[ctx].size() > left) @(posedge clk);
    if (at_request) begin
      // raised in the second half of a cycle in which a burst request loads, so that the load
      // and the first cycle of the discard meet at one edge
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!loading_request(ctx) && waited < 5000);
      if (!loading_request(ctx)) fail($sformatf("no %s request to discard at", ctx_name(ctx)));
      discard[ctx] = 1'b1;
    end else begin
      discard[ctx] <= 1'b1;
    end
    in_discard[ctx] = 1;
    repeat (2) @(posedge clk);
    req_rises_in_discard[ctx] = 0;
    count_rises[ctx] = 1;
    hold = 0;
    while (ctx_busy[ctx] || bursts[ctx].size() != 0 || hold < 20) begin
      if (out_valid[ctx]) fail($sformatf("%s point offered under discard", ctx_name(ctx)));
      if (!ctx_busy[ctx]) hold++;
      if (!ctx_busy[ctx] && bursts[ctx].size() != 0) begin
        fail($sformatf("%s busy fell with beats outstanding", ctx_name(ctx)));
      end
      @(posedge clk);
    end
    count_rises[ctx] = 0;
    if (req_rises_in_discard[ctx] != 0)
      fail($sformatf("new %s request under discard", ctx_name(ctx)));
    if (beats_requested[ctx] != beats_returned[ctx]) fail("beats lost under discard");
    discard[ctx] <= 1'b0;
    @(posedge clk);
    in_discard[ctx] = 0;
    exp_q[ctx].delete();
    repeat (5) @(posedge clk);
    if (ctx_busy[ctx] || out_valid[ctx] || (ctx == Bld && done)) begin
      fail($sformatf("%s activity after discard", ctx_name(ctx)));
    end
    $display("%0t: %s discard after %0d points, %0d of %0d beats requested", $time, ctx_name(ctx),
             after_points, beats_requested[ctx], expect_beats[ctx]);
  endtask

  task automatic run_discard(input ingest_cmd_t c, input int after_points,
                             input bit at_request = 1'b0);
    int ctx = ctx_of(c);
    prepare(ctx, c, 0);
    send_cmd(ctx, c);
    discard_ctx(ctx, after_points, at_request);
    if (busy) fail("busy after discard");
  endtask

  // fetch state of a context, read from the unit for the room checks
  typedef struct {
    int credit;
    int count;
    int outstanding;
    int burst;
    bit burst_valid;
    bit req_valid;
    bit req_load;
    bit running;
    bit room;
    int held;
    int buf_beats;
  } fetch_view_t;

  function automatic fetch_view_t fetch_view(input int ctx);
    fetch_view_t v;
    if (ctx == Bld) begin
      v.credit = int'(dut.u_fetch.credit_q);
      v.count = int'(dut.u_fetch.buf_count);
      v.outstanding = int'(dut.u_fetch.outstanding_q);
      v.burst = int'(dut.u_fetch.burst_q);
      v.burst_valid = dut.u_fetch.burst_valid_q;
      v.req_valid = dut.u_fetch.req_valid_q;
      v.req_load = dut.u_fetch.req_load;
      v.running = dut.running;
      v.room = dut.room_q;
      v.held = int'(dut.in_pipe_q) + int'(dut.out_count);
      v.buf_beats = 128;
    end else begin
      v.credit = int'(dut.u_rbk.u_fetch.credit_q);
      v.count = int'(dut.u_rbk.u_fetch.buf_count);
      v.outstanding = int'(dut.u_rbk.u_fetch.outstanding_q);
      v.burst = int'(dut.u_rbk.u_fetch.burst_q);
      v.burst_valid = dut.u_rbk.u_fetch.burst_valid_q;
      v.req_valid = dut.u_rbk.u_fetch.req_valid_q;
      v.req_load = dut.u_rbk.u_fetch.req_load;
      v.running = dut.u_rbk.running;
      v.room = dut.u_rbk.room_q;
      v.held = int'(dut.u_rbk.in_pipe_q) + int'(dut.u_rbk.out_count);
      v.buf_beats = 64;
    end
    return v;
  endfunction

  // A sized burst may wait for its beat credit at most one cycle after the buffer has room for
  // all of its beats, because a read returns its credit a cycle late.
  bit room_check;
  bit burst_late[Contexts];
  int bursts_at_room[Contexts];

  always @(posedge clk) begin
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      fetch_view_t v;
      bit waiting;
      v = fetch_view(ctx);
      waiting = room_check && rst_n && !discard[ctx] && v.running && v.burst_valid && !v.req_valid;
      if (waiting && (v.buf_beats - v.count - v.outstanding >= v.burst) && !v.req_load) begin
        if (burst_late[ctx]) begin
          fail($sformatf("%s burst of %0d beats waits with room for it", ctx_name(ctx), v.burst));
        end
        burst_late[ctx] <= 1'b1;
      end else begin
        burst_late[ctx] <= 1'b0;
      end
      if (waiting && v.req_load && (v.credit == v.burst)) bursts_at_room[ctx]++;
    end
  end

  // both contexts stall on full output queues and full beat buffers, and then drain one record at
  // a time across the room of each
  task automatic run_room_boundary(input ingest_cmd_t b, input ingest_cmd_t r);
    int done_before = done_count;
    int settled;
    fetch_view_t v[Contexts];
    prepare(Bld, b, 0);
    prepare(Rbk, r, 0);
    sink_ready_pct = '{0, 0};
    room_check = 1'b1;
    bursts_at_room = '{0, 0};
    fork
      send_cmd(Bld, b);
      send_cmd(Rbk, r);
    join
    settled = 0;
    while (settled < 50 && cycle < 200000) begin
      @(posedge clk);
      v[Bld] = fetch_view(Bld);
      v[Rbk] = fetch_view(Rbk);
      if (v[Bld].held == 8 && v[Rbk].held == 8 && v[Bld].outstanding == 0
          && v[Rbk].outstanding == 0 && v[Bld].burst_valid && v[Rbk].burst_valid
          && !v[Bld].req_valid && !v[Rbk].req_valid) begin
        settled++;
      end else begin
        settled = 0;
      end
    end
    if (settled < 50) fail("contexts did not stall on their rooms");
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      if (v[ctx].room) fail($sformatf("%s record room open with 8 records held", ctx_name(ctx)));
      if (v[ctx].credit != v[ctx].buf_beats - v[ctx].count) begin
        fail($sformatf("%s credit %0d with %0d of %0d beats buffered", ctx_name(ctx),
                       v[ctx].credit, v[ctx].count, v[ctx].buf_beats));
      end
      if (v[ctx].credit >= v[ctx].burst) begin
        fail($sformatf("%s burst of %0d beats held with credit %0d", ctx_name(ctx), v[ctx].burst,
                       v[ctx].credit));
      end
      $display("%0t: %s stalled with %0d of %0d beats buffered, credit %0d, burst %0d", $time,
               ctx_name(ctx), v[ctx].count, v[ctx].buf_beats, v[ctx].credit, v[ctx].burst);
    end
    sink_ready_pct = '{3, 3};
    repeat (4000) @(posedge clk);
    sink_ready_pct = '{100, 100};
    fork
      wait_end(Bld, done_before);
      wait_end(Rbk, 0);
    join
    room_check = 1'b0;
    if (bursts_at_room[Bld] == 0 || bursts_at_room[Rbk] == 0) begin
      fail($sformatf("no burst issued with credit equal to its size (%0d, %0d)",
                     bursts_at_room[Bld], bursts_at_room[Rbk]));
    end
    $display("%0t: room boundary, bursts issued at exact credit: %0d build, %0d readback", $time,
             bursts_at_room[Bld], bursts_at_room[Rbk]);
  endtask

  // both contexts at once, each checked against the model
  task automatic run_dual(input ingest_cmd_t b, input ingest_cmd_t r, input int mix);
    int done_before = done_count;
    longint start = cycle;
    prepare(Bld, b, mix);
    prepare(Rbk, r, mix);
    fork
      begin
        send_cmd(Bld, b);
        wait_end(Bld, done_before);
      end
      begin
        repeat ($urandom_range(200)) @(posedge clk);
        send_cmd(Rbk, r);
        wait_end(Rbk, 0);
      end
    join
    $display("%0t: build N=%0d and readback N=%0d together, %0d cycles", $time, b.count, r.count,
             cycle - start);
  endtask

  // one context discarded while the other completes
  task automatic run_dual_discard(input ingest_cmd_t b, input ingest_cmd_t r, input int victim);
    int done_before = done_count;
    prepare(Bld, b, 0);
    prepare(Rbk, r, 0);
    fork
      begin
        send_cmd(Bld, b);
        if (victim == Bld) discard_ctx(Bld, 50);
        else wait_end(Bld, done_before);
      end
      begin
        send_cmd(Rbk, r);
        if (victim == Rbk) discard_ctx(Rbk, 50);
        else wait_end(Rbk, 0);
      end
    join
    if (busy) fail("busy after discard");
  endtask

  // the build context keeps one point a cycle at full memory speed while the readback
  // consumer holds ctr_ready low
  task automatic run_dual_rate();
    ingest_cmd_t b;
    ingest_cmd_t r;
    longint start;
    longint cycles;
    longint stalled_before;
    int done_before;
    req_ready_pct = 100;
    rsp_valid_pct = 100;
    latency_min = 100;
    latency_max = 100;
    sink_ready_pct = '{100, 0};
    r = new_rbk(40'h30_0000_0000, 4000, 0, 0, 0);
    b = new_cmd(40'h31_0000_0000, 8192, FmtFp32, 0, 0, 0, 0, 1'b0);
    prepare(Rbk, r, 0);
    prepare(Bld, b, 0);
    send_cmd(Rbk, r);
    repeat (300) @(posedge clk);
    if (!out_valid[Rbk]) fail("readback stream not waiting on its consumer");
    done_before = done_count;
    stalled_before = stalled[Rbk];
    start = cycle;
    send_cmd(Bld, b);
    wait_end(Bld, done_before);
    cycles = cycle - start;
    if (cycles > 8192 + 300) begin
      fail($sformatf("8192 fp32 records took %0d cycles beside a stalled readback", cycles));
    end
    if (stalled[Rbk] - stalled_before < cycles - 10) begin
      fail($sformatf(
           "readback consumer stalled for %0d of %0d cycles only",
           stalled[Rbk] - stalled_before,
           cycles
           ));
    end
    $display("%0t: 8192 fp32 records in %0d cycles beside a stalled readback", $time, cycles);
    sink_ready_pct = '{75, 60};
    wait_end(Rbk, 0);
  endtask

  initial begin
    bit perf;
    bit dual;
    bit boundary;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    discard = '0;
    cmd_valid = '0;
    cmd = '{default: '0};
    in_discard = '{0, 0};
    count_rises = '{0, 0};
    req_ready_pct = 70;
    rsp_valid_pct = 80;
    latency_min = 5;
    latency_max = 60;
    sink_ready_pct = '{75, 75};
    error_pct = 0;
    perf = $test$plusargs("perf");
    dual = $test$plusargs("dual");
    boundary = $test$plusargs("boundary");
    room_check = 1'b0;
    burst_late = '{0, 0};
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
      sink_ready_pct = '{100, 100};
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
    end else if (boundary) begin
      req_ready_pct = 100;
      rsp_valid_pct = 100;
      latency_min = 20;
      latency_max = 60;
      run_room_boundary(new_cmd(40'h50_0000_0000, 3000, FmtFp32, 0, 0, 0, 0, 1'b0),
                        new_rbk(40'h51_0000_0000, 3000, 0, 0, 0));
      rsp_valid_pct = 70;
      run_room_boundary(new_cmd(40'h52_0000_0A40, 2500, FmtInt16, 0, -9, -9, -9, 1'b0),
                        new_rbk(40'h53_0000_0520, 2100, -3, -3, -3));
    end else if (dual) begin
      // independent random ready on pt and ctr
      for (int n = 0; n < 8; n++) begin
        ingest_cmd_t b;
        ingest_cmd_t r;
        sink_ready_pct = '{$urandom_range(100, 10), $urandom_range(100, 5)};
        rsp_valid_pct = $urandom_range(100, 40);
        req_ready_pct = $urandom_range(100, 30);
        b = new_cmd(
            (longint'(n) << 32) | (longint'($urandom_range(
                16'hFFFF
            )) << 8),
            $urandom_range(
                1, 2500
            ),
            ($urandom_range(
                1
            ) == 0) ? FmtFp32 : FmtInt16,
            $urandom_range(
                16
            ) - 8,
            -int'($urandom_range(
                32768
            )),
            -int'($urandom_range(
                32768
            )),
            int'($urandom_range(
                63488
            )) - 32768,
            1'b0
        );
        r = new_rbk(
            (longint'(n + 64) << 32) | (longint'($urandom_range(
                16'hFFFF
            )) << 8),
            $urandom_range(
                1, 2500
            ),
            -int'($urandom_range(
                1000
            )),
            -int'($urandom_range(
                1000
            )),
            -int'($urandom_range(
                1000))
        );
        $display("dual %0d: pt ready %0d%%, ctr ready %0d%%", n, sink_ready_pct[Bld],
                 sink_ready_pct[Rbk]);
        run_dual(b, r, n % 2);
      end
      sink_ready_pct = '{75, 75};
      req_ready_pct  = 70;
      rsp_valid_pct  = 80;

      // a discard of one context leaves the other intact
      run_dual_discard(new_cmd(40'h40_0000_0000, 1500, FmtFp32, 0, 0, 0, 0, 1'b0), new_rbk(
                       40'h41_0000_0000, 1500, 0, 0, 0), Rbk);
      run_dual_discard(new_cmd(40'h42_0000_0000, 1500, FmtInt16, 0, 0, 0, 0, 1'b0), new_rbk(
                       40'h43_0000_0000, 1500, -7, -7, -7), Bld);
      run_dual(new_cmd(40'h44_0000_0100, 700, FmtFp32, 2, -100, -100, -100, 1'b0), new_rbk(
               40'h45_0000_0200, 900, 0, 0, 0), 1);

      // build rate beside a stalled readback consumer
      run_dual_rate();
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
      run_cmd(new_rbk(40'h00_0009_0000, 130, -300, -400, 1000), 0);

      // slow sink and bursty memory
      sink_ready_pct = '{20, 20};
      rsp_valid_pct  = 40;
      run_cmd(new_cmd(40'h00_000A_0000, 600, FmtFp32, 2, -100, -100, -100, 1'b0), 0);
      run_cmd(new_rbk(40'h00_000B_0700, 603, 0, 0, 0), 0);
      sink_ready_pct = '{75, 75};
      rsp_valid_pct  = 80;

      // discard mid-stream, then a clean command
      run_discard(new_cmd(40'h00_000C_0000, 3000, FmtFp32, 0, 0, 0, 0, 1'b0), 100);
      run_cmd(new_cmd(40'h00_000D_0000, 500, FmtFp32, 1, -10, -10, -10, 1'b0), 0);
      sink_ready_pct = '{5, 5};
      run_discard(new_cmd(40'h00_000E_0000, 2000, FmtInt16, 0, 0, 0, 0, 1'b0), 3);
      sink_ready_pct = '{75, 75};
      run_cmd(new_cmd(40'h00_000F_0000, 257, FmtInt16, 0, 0, 0, 0, 1'b0), 1);
      run_discard(new_rbk(40'h00_000F_8000, 1200, 0, 0, 0), 20);
      run_cmd(new_rbk(40'h00_000F_C000, 99, -1, -2, -3), 1);

      // discards that meet a burst request at one edge
      run_discard(new_cmd(40'h00_0013_0000, 3000, FmtFp32, 0, 0, 0, 0, 1'b0), 20, 1'b1);
      run_discard(new_rbk(40'h00_0014_0000, 2000, 0, 0, 0), 20, 1'b1);
      run_cmd(new_cmd(40'h00_0015_0000, 300, FmtInt16, 0, 0, 0, 0, 1'b0), 1);

      // error responses and a reset under traffic
      error_pct = 5;
      run_cmd(new_cmd(40'h00_0010_0000, 700, FmtFp32, 3, -50, -60, -70, 1'b0), 0);
      error_pct = 0;
      run_reset(new_cmd(40'h00_0011_0000, 2000, FmtFp32, 0, 0, 0, 0, 1'b0), 40);
      run_cmd(new_cmd(40'h00_0012_0000, 333, FmtFp32, -2, 0, 0, 0, 1'b0), 0);

      // random commands, a quarter of them readbacks
      for (int n = 0; n < 6; n++) begin
        fmt_e format;
        longint addr;
        int count;
        int scale;
        bit readback;
        readback = ($urandom_range(3) == 0);
        format = (readback || $urandom_range(1) == 1) ? FmtInt16 : FmtFp32;
        addr = (longint'($urandom_range(16'hFFFF)) << 8) | (longint'($urandom_range(255)) << 32);
        count = $urandom_range(1, 1500);
        scale = readback ? 0 : $urandom_range(24) - 12;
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
                readback
                ), $urandom_range(1));
      end
    end

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
/* verilator coverage_on */
