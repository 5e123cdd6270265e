/* verilator coverage_off */
module axi_dram #(
  parameter int ID_BITS = 8,
  parameter int ADDR_BITS = 40,
  parameter int DATA_BITS = 256
) (
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic                   awvalid,
  output logic                   awready,
  input  logic [ID_BITS-1:0]     awid,
  input  logic [ADDR_BITS-1:0]   awaddr,
  input  logic [7:0]             awlen,
  input  logic [2:0]             awsize,
  input  logic [1:0]             awburst,
  input  logic [3:0]             awcache,
  input  logic [2:0]             awprot,
  input  logic                   wvalid,
  output logic                   wready,
  input  logic [DATA_BITS-1:0]   wdata,
  input  logic [DATA_BITS/8-1:0] wstrb,
  input  logic                   wlast,
  output logic                   bvalid,
  input  logic                   bready,
  output logic [ID_BITS-1:0]     bid,
  output logic [1:0]             bresp,
  input  logic                   arvalid,
  output logic                   arready,
  input  logic [ID_BITS-1:0]     arid,
  input  logic [ADDR_BITS-1:0]   araddr,
  input  logic [7:0]             arlen,
  input  logic [2:0]             arsize,
  input  logic [1:0]             arburst,
  input  logic [3:0]             arcache,
  input  logic [2:0]             arprot,
  output logic                   rvalid,
  input  logic                   rready,
  output logic [ID_BITS-1:0]     rid,
  output logic [DATA_BITS-1:0]   rdata,
  output logic [1:0]             rresp,
  output logic                   rlast
);

  localparam int BEAT_BYTES = DATA_BITS / 8;
  localparam int CLIENT_SHIFT = ID_BITS - 3;
  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 64;
  localparam int W_BUFFER = 64;
  localparam int SLOW_RANGES = 2;

  typedef struct {
    logic [ID_BITS-1:0] id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned ready_at;
    int resp;
    int resp_beat;
    longint unsigned accepted_at;
  } read_t;

  typedef struct {
    logic [ID_BITS-1:0] id;
    longint unsigned addr;
    int len;
    int resp;
    longint unsigned accepted_at;
  } write_t;

  typedef struct {
    logic [DATA_BITS-1:0] data;
    logic [BEAT_BYTES-1:0] strobe;
    bit last;
  } beat_t;

  typedef struct {
    logic [ID_BITS-1:0] id;
    int resp;
    longint unsigned ready_at;
    longint unsigned addr;
  } response_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned from_cycle;
    bit on_read;
    bit on_write;
    int client;
    int resp;
    int count;
  } error_rule_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int extra;
  } slow_range_t;

  // settings
  int latency = 100;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  int b_delay_min = 1;
  int b_delay_max = 1;
  bit reorder = 0;
  bit interleave = 0;
  bit check_protocol = 1;

  // long stalls of one channel, chance per mille per cycle of starting one
  localparam int STALL_AR = 0;
  localparam int STALL_AW = 1;
  localparam int STALL_W = 2;
  localparam int STALL_R = 3;
  localparam int STALL_B = 4;
  int stall_permille[5] = '{default: 0};
  int stall_min[5] = '{default: 0};
  int stall_max[5] = '{default: 0};
  int stall_left[5] = '{default: 0};
  longint unsigned stall_cycles[5] = '{default: 0};
  longint unsigned cring_low = 0;
  longint unsigned cring_high = 0;
  slow_range_t slow_ranges[SLOW_RANGES];

  // the write response of one address waits while b_hold is set, so a test can release it in a chosen cycle
  bit b_hold = 0;
  longint unsigned b_hold_addr = 0;

  // state
  longint unsigned cycle = 0;
  read_t reads[$];
  write_t writes[$];
  beat_t wbeats[$];
  response_t responses[$];
  error_rule_t rules[$];
  int current_read = -1;
  bit prefer_write = 0;
  int writes_open = 0;
  int writes_open_client[8];

  // counters
  longint unsigned read_beats[8];
  longint unsigned write_beats[8];
  longint unsigned read_bursts[8];
  longint unsigned write_bursts[8];
  longint unsigned write_strobe_bytes = 0;
  longint unsigned read_errors = 0;
  longint unsigned write_errors = 0;
  longint unsigned probe_low[4];
  longint unsigned probe_high[4];
  longint unsigned probe_read_bytes[4];
  longint unsigned slow_read_bursts[SLOW_RANGES];
  int max_reads_open = 0;
  int max_writes_open = 0;
  int interleaved_beats = 0;
  int reordered_bursts = 0;
  int protocol_errors = 0;
  longint unsigned last_read_cycle = 0;
  longint unsigned last_write_cycle = 0;
  longint unsigned cpl_aw_cycle = 0;
  longint unsigned cpl_b_cycle = 0;
  int cpl_writes = 0;
  int cpl_write_errors = 0;
  event cpl_written;

  // an error on the first job response handed out from a given cycle on
  longint unsigned timed_error_cycle = 0;
  int timed_error_resp = 0;

  // an error on one beat of the next read burst of a client, the other beats OKAY
  bit beat_error_armed = 0;
  int beat_error_client = 0;
  int beat_error_index = 0;
  int beat_error_resp = 0;

  // first error response handed to the master
  bit first_error_valid = 0;
  longint unsigned first_error_addr = 0;
  int first_error_client = 0;
  int first_error_resp = 0;

  function automatic bit roll(int percent);
    return percent >= 100 || ($urandom_range(99) < percent);
  endfunction

  function automatic int client_of(logic [ID_BITS-1:0] id);
    return int'(id >> CLIENT_SHIFT);
  endfunction

  // settings and counters

  task automatic clear_counters();
    for (int i = 0; i < 8; i++) begin
      read_beats[i] = 0;
      write_beats[i] = 0;
      read_bursts[i] = 0;
      write_bursts[i] = 0;
    end
    for (int i = 0; i < 4; i++) probe_read_bytes[i] = 0;
    write_strobe_bytes = 0;
    read_errors = 0;
    write_errors = 0;
    max_reads_open = 0;
    max_writes_open = 0;
    interleaved_beats = 0;
    reordered_bursts = 0;
  endtask

  task automatic set_probe(int index, longint unsigned low, longint unsigned high);
    probe_low[index] = low;
    probe_high[index] = high;
    probe_read_bytes[index] = 0;
  endtask

  // extra read latency for bursts that start inside a range, zero cycles or zero size to turn it off
  task automatic set_slow_range(int index, longint unsigned base, longint unsigned size, int extra);
    slow_ranges[index].base = base;
    slow_ranges[index].size = size;
    slow_ranges[index].extra = extra;
    slow_read_bursts[index] = 0;
  endtask

  task automatic clear_slow_ranges();
    for (int i = 0; i < SLOW_RANGES; i++) set_slow_range(i, 0, 0, 0);
  endtask

  function automatic int slow_range_of(longint unsigned addr);
    for (int i = 0; i < SLOW_RANGES; i++)
      if (slow_ranges[i].size != 0 && slow_ranges[i].extra != 0 && addr >= slow_ranges[i].base &&
          addr - slow_ranges[i].base < slow_ranges[i].size)
        return i;
    return -1;
  endfunction

  task automatic set_traffic(int ready_pct, int valid_pct, bit shuffle, int b_delay);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = valid_pct;
    b_valid_pct = valid_pct;
    reorder = shuffle;
    interleave = shuffle;
    b_delay_min = 1;
    b_delay_max = b_delay;
  endtask

  task automatic full_speed();
    set_traffic(100, 100, 0, 1);
  endtask

  task automatic set_stall(int channel, int permille, int shortest, int longest);
    stall_permille[channel] = permille;
    stall_min[channel] = shortest;
    stall_max[channel] = longest;
    stall_left[channel] = 0;
  endtask

  task automatic clear_stalls();
    for (int channel = 0; channel < 5; channel++) set_stall(channel, 0, 0, 0);
  endtask

  function automatic bit stalled(int channel);
    return stall_left[channel] > 0;
  endfunction

  task automatic add_error(longint unsigned low, longint unsigned high, longint unsigned from_cycle,
                           bit on_read, bit on_write, int client, int resp, int count);
    error_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.from_cycle = from_cycle;
    rule.on_read = on_read;
    rule.on_write = on_write;
    rule.client = client;
    rule.resp = resp;
    rule.count = count;
    rules.push_back(rule);
  endtask

  task automatic clear_errors();
    rules.delete();
    timed_error_resp = 0;
    beat_error_armed = 0;
  endtask

  task automatic add_beat_error(int client, int index, int resp);
    beat_error_client = client;
    beat_error_index = index;
    beat_error_resp = resp;
    beat_error_armed = 1;
  endtask

  task automatic add_timed_error(longint unsigned from_cycle, int resp);
    timed_error_cycle = from_cycle;
    timed_error_resp = resp;
  endtask

  function automatic longint unsigned read_total();
    longint unsigned total = 0;
    for (int i = 0; i < 8; i++) total += read_beats[i] * BEAT_BYTES;
    return total;
  endfunction

  function automatic longint unsigned write_total();
    longint unsigned total = 0;
    for (int i = 0; i < 8; i++) total += write_beats[i] * BEAT_BYTES;
    return total;
  endfunction

  function automatic int reads_open();
    return reads.size();
  endfunction

  function automatic int writes_outstanding();
    return writes_open;
  endfunction

  // error injection

  function automatic int pick_resp(bit is_read, longint unsigned addr, int len,
                                   logic [ID_BITS-1:0] id);
    longint unsigned last_byte = addr + longint'(len + 1) * BEAT_BYTES - 1;
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].count == 0) continue;
      if (is_read ? !rules[i].on_read : !rules[i].on_write) continue;
      if (rules[i].client >= 0 && rules[i].client != client_of(id)) continue;
      if (cycle < rules[i].from_cycle) continue;
      if (last_byte < rules[i].low || addr > rules[i].high) continue;
      if (rules[i].count > 0) rules[i].count--;
      return rules[i].resp;
    end
    return 0;
  endfunction

  // descriptor fetches and completion records are not job traffic, so they keep their response
  function automatic int timed_resp(logic [ID_BITS-1:0] id, longint unsigned addr, int resp);
    int chosen = resp;
    bit record = cring_high > cring_low && addr >= cring_low && addr < cring_high;
    if (timed_error_resp != 0 && cycle >= timed_error_cycle && client_of(id) != 0 && !record) begin
      chosen = timed_error_resp;
      timed_error_resp = 0;
    end
    return chosen;
  endfunction

  // protocol checks on the master

  function automatic void check_burst(string channel, longint unsigned addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot);
    if (!check_protocol) return;
    if (size != 3'd5 || burst != 2'b01 || len > 8'd15 || cache != 4'b0011 || prot != 3'b000 ||
        addr[4:0] != 5'd0) begin
      protocol_errors++;
      $error("dram: %s burst addr %h len %0d size %0d burst %0d cache %b prot %b breaks the interface",
             channel, addr, len, size, burst, cache, prot);
    end
    if ((addr >> 12) != ((addr + (longint'(len) + 1) * BEAT_BYTES - 1) >> 12)) begin
      protocol_errors++;
      $error("dram: %s burst addr %h len %0d crosses 4 KiB", channel, addr, len);
    end
  endfunction

  // read beat choice

  function automatic bit read_eligible(int index, longint unsigned next_cycle);
    if (reads[index].ready_at > next_cycle) return 0;
    for (int j = 0; j < index; j++)
      if (reads[j].id == reads[index].id) return 0;
    return 1;
  endfunction

  function automatic int choose_read(longint unsigned next_cycle);
    int candidates[$];
    if (current_read >= 0 && current_read < reads.size() && !interleave &&
        read_eligible(current_read, next_cycle))
      return current_read;
    for (int i = 0; i < reads.size(); i++) begin
      if (read_eligible(i, next_cycle)) begin
        if (!reorder && !interleave) return i;
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic int choose_response();
    int candidates[$];
    for (int i = 0; i < responses.size(); i++) begin
      bit older_same_id = 0;
      if (responses[i].ready_at > cycle || (b_hold && responses[i].addr == b_hold_addr)) continue;
      for (int j = 0; j < i; j++) if (responses[j].id == responses[i].id) older_same_id = 1;
      if (older_same_id) continue;
      if (!reorder) return i;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // write data into memory once address and data are both present

  task automatic drain_writes();
    while (writes.size() > 0 && wbeats.size() > 0) begin
      write_t head = writes[0];
      int beats_here = 0;
      bit complete = 0;
      foreach (wbeats[i]) begin
        beats_here++;
        if (wbeats[i].last) begin
          complete = 1;
          break;
        end
      end
      if (!complete) break;
      if (check_protocol && beats_here != head.len + 1) begin
        protocol_errors++;
        $error("dram: write burst at %h has %0d beats, awlen says %0d", head.addr, beats_here,
               head.len + 1);
      end
      write_beats[client_of(head.id)] += beats_here;
      for (int beat = 0; beat < beats_here; beat++) begin
        beat_t b = wbeats.pop_front();
        if (head.resp == 0)
          tb_pkg::dram_write_beat(head.addr + longint'(beat) * BEAT_BYTES, b.data, b.strobe);
      end
      begin
        response_t r;
        r.id = head.id;
        r.resp = head.resp;
        r.ready_at = cycle + longint'($urandom_range(b_delay_max, b_delay_min));
        r.addr = head.addr;
        responses.push_back(r);
      end
      void'(writes.pop_front());
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      responses.delete();
      current_read = -1;
      writes_open = 0;
      foreach (writes_open_client[i]) writes_open_client[i] = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin
      bit r_hold;
      bit w_want;
      int pick;
      cycle++;

      // channel stalls
      for (int channel = 0; channel < 5; channel++) begin
        if (stall_left[channel] > 0) begin
          stall_left[channel]--;
          stall_cycles[channel]++;
        end else if (stall_permille[channel] > 0 && $urandom_range(999) < stall_permille[channel]) begin
          stall_left[channel] = $urandom_range(stall_max[channel], stall_min[channel]);
        end
      end

      // address handshakes
      if (arvalid && arready) begin
        read_t r;
        int slow;
        r.id = arid;
        r.addr = longint'(araddr);
        r.len = int'(arlen);
        r.beat = 0;
        r.ready_at = cycle + longint'(latency);
        slow = slow_range_of(r.addr);
        if (slow >= 0) begin
          r.ready_at += longint'(slow_ranges[slow].extra);
          slow_read_bursts[slow]++;
        end
        r.accepted_at = cycle;
        r.resp = pick_resp(1, r.addr, r.len, arid);
        r.resp_beat = -1;
        if (beat_error_armed && client_of(arid) == beat_error_client && r.len >= beat_error_index) begin
          r.resp = beat_error_resp;
          r.resp_beat = beat_error_index;
          beat_error_armed = 0;
        end
        check_burst("read", r.addr, arlen, arsize, arburst, arcache, arprot);
        read_bursts[client_of(arid)]++;
        if (r.resp != 0) read_errors++;
        reads.push_back(r);
        if (reads.size() > max_reads_open) max_reads_open = reads.size();
        if (check_protocol && reads.size() > MAX_READS) begin
          protocol_errors++;
          $error("dram: %0d read bursts outstanding, the interface allows %0d", reads.size(),
                 MAX_READS);
        end
      end
      if (awvalid && awready) begin
        write_t w;
        w.id = awid;
        w.addr = longint'(awaddr);
        w.len = int'(awlen);
        w.accepted_at = cycle;
        w.resp = pick_resp(0, w.addr, w.len, awid);
        check_burst("write", w.addr, awlen, awsize, awburst, awcache, awprot);
        write_bursts[client_of(awid)]++;
        if (w.resp != 0) write_errors++;
        // build writes belong to the job in the build slot, which may run on past this record
        if (cring_high > cring_low && w.addr >= cring_low && w.addr < cring_high) begin
          cpl_aw_cycle = cycle;
          if (writes_open != writes_open_client[2]) begin
            protocol_errors++;
            $error("dram: completion record written at %h with %0d writes still unanswered",
                   w.addr, writes_open - writes_open_client[2]);
          end
        end
        writes.push_back(w);
        writes_open++;
        writes_open_client[client_of(awid)]++;
        if (writes_open > max_writes_open) max_writes_open = writes_open;
        if (check_protocol && writes_open > MAX_WRITES) begin
          protocol_errors++;
          $error("dram: %0d write bursts outstanding, the interface allows %0d", writes_open,
                 MAX_WRITES);
        end
      end

      // data handshakes
      if (wvalid && wready) begin
        beat_t b;
        b.data = wdata;
        b.strobe = wstrb;
        b.last = wlast;
        wbeats.push_back(b);
        write_strobe_bytes += longint'($countones(wstrb));
        last_write_cycle = cycle;
      end
      drain_writes();

      if (rvalid && rready) begin
        int index;
        index = current_read;
        read_beats[client_of(reads[index].id)]++;
        for (int p = 0; p < 4; p++)
          if (probe_high[p] > probe_low[p] && reads[index].addr >= probe_low[p] &&
              reads[index].addr < probe_high[p])
            probe_read_bytes[p] += BEAT_BYTES;
        last_read_cycle = cycle;
        if (rresp != 0 && !first_error_valid) begin
          first_error_valid = 1;
          first_error_addr = reads[index].addr;
          first_error_client = client_of(reads[index].id);
          first_error_resp = rresp;
        end
        reads[index].beat++;
        if (reads[index].beat > reads[index].len) begin
          reads.delete(index);
          current_read = -1;
        end
      end

      if (bvalid && bready) begin
        int index;
        index = -1;
        foreach (responses[i]) if (responses[i].id == bid && index < 0) index = i;
        if (cring_high > cring_low && client_of(bid) == 5 && cpl_aw_cycle != 0 &&
            cpl_b_cycle < cpl_aw_cycle) begin
          cpl_b_cycle = cycle;
          cpl_writes++;
          if (responses[index].resp != 0) cpl_write_errors++;
          ->cpl_written;
        end
        if (bresp != 0 && !first_error_valid) begin
          first_error_valid = 1;
          first_error_addr = responses[index].addr;
          first_error_client = client_of(bid);
          first_error_resp = bresp;
        end
        responses.delete(index);
        writes_open--;
        writes_open_client[client_of(bid)]--;
      end

      // one beat per cycle across reads and writes
      r_hold = rvalid && !rready;
      w_want = wvalid || (writes.size() > 0);
      if (r_hold) begin
        wready <= 1'b0;
      end else begin
        pick = (roll(r_valid_pct) && !stalled(STALL_R)) ? choose_read(cycle + 1) : -1;
        if (pick >= 0 && w_want && prefer_write) pick = -1;
        if (pick >= 0 || w_want) prefer_write = !prefer_write;
        if (pick >= 0) begin
          logic [DATA_BITS-1:0] data;
          read_t r;
          r = reads[pick];
          if (current_read >= 0 && current_read != pick && reads[current_read].beat > 0)
            interleaved_beats++;
          if (r.beat == 0 && pick != 0) reordered_bursts++;
          tb_pkg::dram_read_beat(r.addr + longint'(r.beat) * BEAT_BYTES, data);
          current_read = pick;
          rvalid <= 1'b1;
          rid <= r.id;
          rdata <= data;
          rresp <= 2'((r.resp_beat >= 0 && r.beat != r.resp_beat) ? 0 : timed_resp(r.id, r.addr, r.resp));
          rlast <= (r.beat == r.len);
          wready <= 1'b0;
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
          wready <= roll(w_ready_pct) && !stalled(STALL_W) && (wbeats.size() < W_BUFFER);
        end
      end

      // write responses
      if (!bvalid || bready) begin
        int index;
        index = (roll(b_valid_pct) && !stalled(STALL_B)) ? choose_response() : -1;
        if (index >= 0) begin
          bvalid <= 1'b1;
          bid <= responses[index].id;
          bresp <= 2'(timed_resp(responses[index].id, responses[index].addr,
                                 responses[index].resp));
          // move it to the front so that the handshake finds this one first
          if (index != 0) begin
            response_t chosen;
            chosen = responses[index];
            responses.delete(index);
            responses.push_front(chosen);
          end
        end else begin
          bvalid <= 1'b0;
        end
      end

      arready <= roll(ar_ready_pct) && !stalled(STALL_AR);
      awready <= roll(aw_ready_pct) && !stalled(STALL_AW);
    end
  end

  // valid and payload held until ready
  property held(logic valid, logic ready, logic [ADDR_BITS+ID_BITS+7:0] payload);
    @(posedge clk) disable iff (!rst_n || !check_protocol)
      valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_held: assert property (held(arvalid, arready, {araddr, arid, arlen}))
    else $error("dram: arvalid dropped or address changed before arready");
  a_aw_held: assert property (held(awvalid, awready, {awaddr, awid, awlen}))
    else $error("dram: awvalid dropped or address changed before awready");
  a_w_held: assert property (@(posedge clk) disable iff (!rst_n || !check_protocol)
      wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb) && $stable(wlast))
    else $error("dram: wvalid dropped or data changed before wready");
  a_no_x: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({arvalid, awvalid, wvalid, rready, bready}))
    else $error("dram: unknown value on a master valid or ready");

endmodule
/* verilator coverage_on */
