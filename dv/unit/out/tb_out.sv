/* verilator coverage_off */
module tb_out;
  import hfps_pkg::*;

  localparam int unsigned BeatBytes = DataBits / 8;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // knobs
  int jobs;
  int ready_pct;
  int rsp_delay_max;
  int discard_pct;
  int cpl_err_pct;
  int data_err_pct;
  int m_max;
  bit streams_open;
  longint watchdog;

  // job
  typedef struct {
    int     m;
    int     k;
    mode_e  mode;
    bit     discard_job;
    bit     record_only;
    longint sample_addr;
    longint coord_addr;
    longint group_addr;
  } job_rec_t;

  job_rec_t job;
  bit stop_drivers;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // dut
  logic discard;
  logic cmd_valid;
  logic cmd_ready;
  out_cmd_t cmd;
  logic smp_valid;
  logic smp_ready;
  out_sample_t smp;
  logic row_valid;
  logic row_ready;
  row_entry_t row;
  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl;
  logic [AddrBits-1:0] cpl_addr;
  logic cpl_done;
  logic cpl_err;
  logic [1:0] cpl_resp_out;
  logic wr_req_valid;
  logic wr_req_ready;
  wr_req_t wr_req;
  logic wr_dat_valid;
  logic wr_dat_ready;
  wr_dat_t wr_dat;
  logic wr_rsp_valid;
  wr_rsp_t wr_rsp;
  logic busy;

  hfps_out #(
      .CFG         (CFG),
      .cmd_t       (out_cmd_t),
      .out_sample_t(out_sample_t),
      .row_entry_t (row_entry_t),
      .cpl_t       (cpl_t),
      .wr_req_t    (wr_req_t),
      .wr_dat_t    (wr_dat_t),
      .wr_rsp_t    (wr_rsp_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .discard_i     (discard),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .smp_valid_i   (smp_valid),
      .smp_ready_o   (smp_ready),
      .smp_i         (smp),
      .row_valid_i   (row_valid),
      .row_ready_o   (row_ready),
      .row_i         (row),
      .cpl_valid_i   (cpl_valid),
      .cpl_ready_o   (cpl_ready),
      .cpl_i         (cpl),
      .cpl_addr_i    (cpl_addr),
      .cpl_done_o    (cpl_done),
      .cpl_err_o     (cpl_err),
      .cpl_resp_o    (cpl_resp_out),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready),
      .wr_req_o      (wr_req),
      .wr_dat_valid_o(wr_dat_valid),
      .wr_dat_ready_i(wr_dat_ready),
      .wr_dat_o      (wr_dat),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i      (wr_rsp),
      .busy_o        (busy)
  );

  // stop after a few errors, because a fault that repeats every cycle would fill the log
  function automatic void fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // memory model: expected bytes, written bytes
  byte unsigned expect_mem[longint];
  byte unsigned mem       [longint];
  bit           done_mem  [longint];

  function automatic void expect_word(longint addr, int bytes, longint unsigned value);
    for (int b = 0; b < bytes; b++) begin
      expect_mem[addr+b] = byte'(value >> (8 * b));
    end
  endfunction

  // write slave
  typedef struct {
    longint addr;
    int     len;
    int     id;
    bit     is_cpl;
    int     beat;
  } aw_rec_t;

  typedef struct {
    int         id;
    logic [1:0] resp;
    longint     due;
    bit         is_cpl;
  } b_rec_t;

  aw_rec_t       aw_queue           [$];
  b_rec_t        b_queue            [$];
  int            aw_pending;
  int            data_open;
  bit            aw_ready_rand;
  bit            w_ready_rand;
  bit            cpl_handed;
  bit            cpl_aw_seen;
  bit            cpl_rsp_sent;
  logic    [1:0] cpl_resp;
  longint        cpl_target;
  int            bursts;
  bit            last_rsp_cpl;
  bit            cmd_seen_since_cpl;

  assign wr_req_ready = aw_ready_rand;
  assign wr_dat_ready = w_ready_rand && (aw_pending > 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      aw_pending <= 0;
      data_open = 0;
      wr_rsp_valid  <= 1'b0;
      aw_ready_rand <= 1'b0;
      w_ready_rand  <= 1'b0;
    end else begin
      // address
      if (wr_req_valid && wr_req_ready) begin
        aw_rec_t a;
        a.addr = longint'(wr_req.addr);
        a.len = int'(wr_req.len);
        a.id = int'(wr_req.id);
        a.beat = 0;
        a.is_cpl = cpl_handed && (a.addr == cpl_target);
        if (a.addr % BeatBytes != 0) fail($sformatf("burst address %h not beat aligned", a.addr));
        if ((a.addr % 4096) + (a.len + 1) * BeatBytes > 4096)
          fail($sformatf("burst %h len %0d crosses 4 KiB", a.addr, a.len));
        if (a.is_cpl) begin
          if (cpl_aw_seen) fail("second completion write");
          if (data_open != 0)
            fail($sformatf("completion written with %0d data bursts unanswered", data_open));
          if (a.len != 0) fail("completion burst longer than one beat");
          cpl_aw_seen = 1'b1;
        end else begin
          if (!cmd_seen_since_cpl) fail("data burst outside a job");
          data_open++;
          bursts++;
        end
        aw_queue.push_back(a);
      end

      // data
      if (wr_dat_valid && wr_dat_ready) begin
        if (aw_queue.size() == 0) begin
          fail("write data ahead of its address");
        end else begin
          automatic longint base = aw_queue[0].addr + longint'(aw_queue[0].beat) * BeatBytes;
          for (int b = 0; b < BeatBytes; b++) begin
            if (wr_dat.strb[b]) begin
              automatic longint a = base + b;
              automatic byte unsigned v = wr_dat.data[8*b+:8];
              if (!expect_mem.exists(a)) begin
                fail($sformatf("write to unexpected byte %h", a));
              end else if (expect_mem[a] != v) begin
                fail($sformatf("byte %h written %h, expected %h", a, v, expect_mem[a]));
              end
              if (done_mem.exists(a)) fail($sformatf("byte %h written twice", a));
              done_mem[a] = 1'b1;
              mem[a] = v;
            end
          end
          if (!aw_queue[0].is_cpl && wr_dat.strb != '1 && base + BeatBytes < stream_end(base)) begin
            fail($sformatf("partial beat at %h inside a stream", base));
          end
          if (wr_dat.last != (aw_queue[0].beat == aw_queue[0].len)) begin
            fail($sformatf(
                 "last %0d on beat %0d of len %0d", wr_dat.last, aw_queue[0].beat, aw_queue[0].len
                 ));
          end
          aw_queue[0].beat++;
          if (aw_queue[0].beat > aw_queue[0].len) begin
            automatic
            longint
            burst_end = aw_queue[0].addr + longint'(aw_queue[0].len + 1) * BeatBytes;
            b_rec_t r;
            if (!aw_queue[0].is_cpl && !job.discard_job && burst_end % 512 != 0
                && burst_end < stream_end(
                    aw_queue[0].addr
                )) begin
              fail($sformatf("short burst at %h inside a stream", aw_queue[0].addr));
            end
            r.id = aw_queue[0].id;
            r.is_cpl = aw_queue[0].is_cpl;
            r.due = cycle + $urandom_range(rsp_delay_max);
            if (r.is_cpl) begin
              r.resp = cpl_resp;
            end else begin
              r.resp = chance(data_err_pct) ? RespSlvErr : RespOkay;
            end
            b_queue.push_back(r);
            void'(aw_queue.pop_front());
          end
        end
      end

      // responses, in order, always taken
      if (wr_rsp_valid) begin
        if (last_rsp_cpl) begin
          cpl_rsp_sent = 1'b1;
        end else begin
          data_open--;
        end
      end
      wr_rsp_valid <= 1'b0;
      if (b_queue.size() > 0 && b_queue[0].due <= cycle && chance(70)) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp.id <= LidBits'(b_queue[0].id);
        wr_rsp.resp <= b_queue[0].resp;
        last_rsp_cpl <= b_queue[0].is_cpl;
        void'(b_queue.pop_front());
      end

      aw_pending <= aw_queue.size();
      aw_ready_rand <= chance(ready_pct);
      w_ready_rand <= chance(ready_pct);
    end
  end

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // dropping inputs is the rule while discarding, from the second cycle of the discard on, as
  // the readies are registers
  bit discard_seen;

  always @(posedge clk) begin
    discard_seen <= rst_n && discard;
    if (rst_n && discard && discard_seen) begin
      if (!smp_ready || !row_ready || !cmd_ready) fail("input not ready during discard");
      if (cpl_ready) fail("completion ready during discard");
    end
    if (rst_n && discard && cpl_valid && cpl_ready) fail("completion taken during discard");
    if (rst_n && cpl_ready && data_open != 0) fail("completion ready with data bursts unanswered");
    if (rst_n && cpl_ready && streams_open && !stop_drivers)
      fail("completion ready with a stream open");
  end

  // cpl_done count
  int done_count;
  bit done_err;
  logic [1:0] done_resp;
  always @(posedge clk) begin
    if (rst_n && cpl_done) begin
      done_count++;
      done_err = cpl_err;
      done_resp = cpl_resp_out;
      if (!cpl_rsp_sent && !(wr_rsp_valid && last_rsp_cpl))
        fail("cpl_done before the completion response");
    end
    if (rst_n && cpl_err && !cpl_done) fail("cpl_err without cpl_done");
  end


  // end of the stream that holds a byte, rounded up to a beat
  function automatic longint stream_end(longint a);
    longint base [3];
    longint bytes[3];
    base[0]  = job.sample_addr;
    base[1]  = job.coord_addr;
    base[2]  = job.group_addr;
    bytes[0] = 4 * longint'(job.m);
    bytes[1] = 8 * longint'(job.m);
    bytes[2] = 4 * longint'(job.m) * job.k;
    for (int s = 0; s < 3; s++) begin
      if (a >= base[s] && a < base[s] + bytes[s]) begin
        return base[s] + ((bytes[s] + BeatBytes - 1) / BeatBytes) * BeatBytes;
      end
    end
    return 0;
  endfunction

  // stream drivers: tasks fill the queues, one block drives the ports
  out_sample_t smp_queue[$];
  row_entry_t row_queue[$];
  out_cmd_t cmd_next;
  bit cmd_request;
  bit cpl_request;
  cpl_t cpl_record;
  bit discard_request;
  int smp_gap;
  int row_gap;
  int smps_taken;
  int rows_taken;
  int cmds_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      smp_valid <= 1'b0;
      row_valid <= 1'b0;
      cpl_valid <= 1'b0;
      discard   <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_request = 1'b0;
        cmds_taken++;
        if (!discard) cmd_seen_since_cpl = 1'b1;
      end
      if (smp_valid && smp_ready) begin
        void'(smp_queue.pop_front());
        smps_taken++;
        smp_gap = chance(25) ? $urandom_range(6) : 0;
      end else if (!smp_valid && smp_gap > 0) begin
        smp_gap--;
      end
      if (row_valid && row_ready) begin
        void'(row_queue.pop_front());
        rows_taken++;
        row_gap = chance(25) ? $urandom_range(4) : 0;
      end else if (!row_valid && row_gap > 0) begin
        row_gap--;
      end
      if (cpl_valid && cpl_ready) begin
        cpl_request = 1'b0;
        cpl_handed = 1'b1;
        cmd_seen_since_cpl = 1'b0;
      end
      if (discard) begin
        smp_queue.delete();
        row_queue.delete();
        cmd_request = 1'b0;
      end

      cmd_valid <= cmd_request;
      cmd <= cmd_next;
      smp_valid <= (smp_queue.size() > 0) && (smp_gap == 0);
      if (smp_queue.size() > 0) smp <= smp_queue[0];
      row_valid <= (row_queue.size() > 0) && (row_gap == 0);
      if (row_queue.size() > 0) row <= row_queue[0];
      cpl_valid <= cpl_request;
      cpl <= cpl_record;
      discard <= discard_request;
    end
  end

  task automatic drive_samples(job_rec_t j, int signed ox, int signed oy, int signed oz);
    int target;
    if (stop_drivers) return;
    target = smps_taken + j.m;
    for (int i = 0; i < j.m; i++) begin
      out_sample_t s;
      s.index = IdxBits'($urandom());
      s.pos.x = XBits'($urandom());
      s.pos.y = YBits'($urandom());
      s.pos.z = ZBits'($urandom());
      expect_word(j.sample_addr + 4 * i, 4, longint'(s.index));
      expect_word(j.coord_addr + 8 * i, 8, {
                  16'd0, 16'(int'(s.pos.z) + oz), 16'(int'(s.pos.y) + oy), 16'(int'(s.pos.x) + ox)
                  });
      smp_queue.push_back(s);
    end
    while (smps_taken < target && !stop_drivers) @(posedge clk);
  endtask

  task automatic drive_rows(job_rec_t j);
    int target;
    if (stop_drivers) return;
    target = rows_taken + j.m * j.k;
    for (int r = 0; r < j.m; r++) begin
      for (int p = 0; p < j.k; p++) begin
        row_entry_t e;
        e.tag   = tag_t'(r);
        e.pos   = KBits'(p);
        e.index = IdxBits'($urandom());
        e.last  = (p == j.k - 1);
        expect_word(j.group_addr + 4 * (longint'(j.k) * r + p), 4, longint'(e.index));
        row_queue.push_back(e);
      end
    end
    while (rows_taken < target && !stop_drivers) @(posedge clk);
  endtask

  task automatic send_cmd(mode_e mode);
    int target;
    if (stop_drivers) return;
    target = cmds_taken + 1;
    cmd_next.mode = mode;
    cmd_request = 1'b1;
    while (cmds_taken < target && !stop_drivers) @(posedge clk);
  endtask

  task automatic check_complete(job_rec_t j);
    check_samples(j);
    if (j.mode != ModeFps) begin
      for (longint i = 0; i < longint'(j.m) * j.k * 4; i++) begin
        if (!done_mem.exists(j.group_addr + i)) begin
          fail($sformatf("group byte %0d missing", i));
          break;
        end
      end
    end
  endtask

  task automatic check_samples(job_rec_t j);
    for (int i = 0; i < j.m * 4; i++) begin
      if (!done_mem.exists(j.sample_addr + i)) begin
        fail($sformatf("sample byte %0d of %0d missing", i, j.m * 4));
        break;
      end
    end
    for (int i = 0; i < j.m * 8; i++) begin
      if (!done_mem.exists(j.coord_addr + i)) begin
        fail($sformatf("coordinate byte %0d missing", i));
        break;
      end
    end
  endtask

  task automatic run_job(int n);
    int signed ox;
    int signed oy;
    int signed oz;
    longint region;
    cpl_t record;
    longint wait_start;
    int bursts_before;

    region = 64'h10_0000_0000 + longint'(n) * 64'h100_0000;
    job.m  = chance(10) ? $urandom_range(m_max * 4, 1) : $urandom_range(m_max, 1);
    if (chance(10)) job.m = 1;
    job.k = $urandom_range(64, 1);
    job.mode = mode_e'($urandom_range(2));
    job.discard_job = chance(discard_pct);
    job.record_only = chance(10) && !job.discard_job;
    job.sample_addr = region + longint'($urandom_range(63)) * 256;
    job.coord_addr = region + 64'h10_0000 + longint'($urandom_range(63)) * 256;
    job.group_addr = region + 64'h20_0000 + longint'($urandom_range(63)) * 256;
    ox = -$urandom_range(32768);
    oy = -$urandom_range(32768);
    oz = $urandom_range(63488) - 32768;

    cmd_next = '0;
    cmd_next.mode = job.mode;
    cmd_next.m = CountBits'(job.m);
    cmd_next.k = KBits'(job.k);
    cmd_next.ox = 16'(ox);
    cmd_next.oy = 16'(oy);
    cmd_next.oz = 16'(oz);
    cmd_next.sample_addr = AddrBits'(job.sample_addr);
    cmd_next.coord_out_addr = AddrBits'(job.coord_addr);
    cmd_next.group_addr = AddrBits'(job.group_addr);
    cpl_target = region + 64'h30_0000 + longint'($urandom_range(127)) * 32;
    cpl_addr <= AddrBits'(cpl_target);
    cpl_resp = chance(cpl_err_pct) ? (chance(50) ? RespSlvErr : RespDecErr) : RespOkay;
    cpl_handed = 1'b0;
    cpl_aw_seen = 1'b0;
    cpl_rsp_sent = 1'b0;
    done_count = 0;
    stop_drivers = 1'b0;
    streams_open <= 1'b0;

    // sample streams, then the group stream, with a discard at a random point
    bursts_before = bursts;
    fork
      if (!job.record_only) begin
        send_cmd(ModeFps);
        streams_open <= 1'b1;
        drive_samples(job, ox, oy, oz);
        streams_open <= 1'b0;
        if (job.mode != ModeFps && !stop_drivers) begin
          // the group command is the fence on the sample writes
          send_cmd(job.mode);
          if (!stop_drivers) begin
            if (data_open != 0) fail("group command taken with sample writes unanswered");
            check_samples(job);
            streams_open <= 1'b1;
            drive_rows(job);
          end
        end
        streams_open <= 1'b0;
      end
      if (job.discard_job) begin
        repeat ($urandom_range(job.m * 3 + 20)) @(posedge clk);
        stop_drivers = 1'b1;
        discard_request = 1'b1;
        repeat ($urandom_range(40, 1)) @(posedge clk);
        discard_request = 1'b0;
      end
    join
    @(posedge clk);

    // completion record, presented at once or after a pause
    repeat ($urandom_range(3) == 0 ? $urandom_range(30) : 0) @(posedge clk);
    for (int w = 0; w < 8; w++) record[32*w+:32] = $urandom();
    for (int b = 0; b < CplBytes; b++) expect_mem[cpl_target+b] = record[8*b+:8];
    cpl_record  = record;
    cpl_request = 1'b1;
    while (cpl_request) @(posedge clk);
    if (job.record_only) begin
      if (bursts != bursts_before) fail("data written for a job without a command");
    end else if (!job.discard_job) begin
      check_complete(job);
    end

    wait_start = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - wait_start > 20000) begin
        fail("no cpl_done");
        break;
      end
    end
    repeat (5) @(posedge clk);
    if (done_count != 1) fail($sformatf("cpl_done pulsed %0d times", done_count));
    if (done_err != cpl_resp[1])
      fail($sformatf("cpl_err %0d for response %0d", done_err, cpl_resp));
    if (done_resp !== cpl_resp)
      fail($sformatf("record response %0d, the port gave %0d", done_resp, cpl_resp));
    for (int b = 0; b < CplBytes; b++) begin
      if (!done_mem.exists(cpl_target + b)) begin
        fail("completion record incomplete");
        break;
      end
    end
    if (busy) fail("busy after the completion");
    if (data_open != 0 || b_queue.size() != 0) fail("writes left after the completion");
    $display("job %0d: mode %0d m %0d k %0d discard %0d record only %0d cpl resp %0d, %0d bursts",
             n, job.mode, job.m, job.k, job.discard_job, job.record_only, cpl_resp, bursts);
  endtask

  initial begin
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 30;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("RSP_DELAY=%d", rsp_delay_max)) rsp_delay_max = 20;
    if (!$value$plusargs("DISCARD=%d", discard_pct)) discard_pct = 0;
    if (!$value$plusargs("CPL_ERR=%d", cpl_err_pct)) cpl_err_pct = 0;
    if (!$value$plusargs("DATA_ERR=%d", data_err_pct)) data_err_pct = 0;
    if (!$value$plusargs("M_MAX=%d", m_max)) m_max = 100;
    watchdog = 2000000;
    errors = 0;
    cycle = 0;
    bursts = 0;
    rst_n = 1'b0;
    discard_request = 1'b0;
    cmd_request = 1'b0;
    cpl_request = 1'b0;
    cmd_next = '0;
    cpl_record = '0;
    smp_gap = 0;
    row_gap = 0;
    smps_taken = 0;
    rows_taken = 0;
    cmds_taken = 0;
    cpl_addr = '0;
    cpl_handed = 1'b0;
    cmd_seen_since_cpl = 1'b0;
    last_rsp_cpl = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (busy || !cmd_ready) fail("not idle after reset");

    for (int n = 0; n < jobs; n++) begin
      run_job(n);
    end

    if (bursts == 0) fail("no data burst written");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
