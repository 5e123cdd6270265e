/* verilator coverage_off */
module mport_axi_slave
  import mport_tb_pkg::*;
#(
    parameter int unsigned ID_BITS  = 8,
    parameter int unsigned RD_LIMIT = 32,
    parameter int unsigned WR_LIMIT = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // knobs, percentages per cycle
    input int unsigned ar_ready_pct,
    input int unsigned aw_ready_pct,
    input int unsigned w_ready_pct,
    input int unsigned r_valid_pct,
    input int unsigned b_valid_pct,
    input int unsigned switch_pct,
    input int unsigned latency_max,
    input logic        r_hold_i,
    input logic        b_hold_i,

    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic  [ID_BITS-1:0] awid_i,
    input  addr_t               awaddr_i,
    input  logic  [        7:0] awlen_i,
    input  logic  [        2:0] awsize_i,
    input  logic  [        1:0] awburst_i,
    input  logic  [        3:0] awcache_i,
    input  logic  [        2:0] awprot_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    input  beat_t               wdata_i,
    input  strb_t               wstrb_i,
    input  logic                wlast_i,
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic  [ID_BITS-1:0] bid_o,
    output logic  [        1:0] bresp_o,
    input  logic                arvalid_i,
    output logic                arready_o,
    input  logic  [ID_BITS-1:0] arid_i,
    input  addr_t               araddr_i,
    input  logic  [        7:0] arlen_i,
    input  logic  [        2:0] arsize_i,
    input  logic  [        1:0] arburst_i,
    input  logic  [        3:0] arcache_i,
    input  logic  [        2:0] arprot_i,
    output logic                rvalid_o,
    input  logic                rready_i,
    output logic  [ID_BITS-1:0] rid_o,
    output beat_t               rdata_o,
    output logic  [        1:0] rresp_o,
    output logic                rlast_o
);

  typedef struct {
    logic [ID_BITS-1:0] id;
    addr_t              addr;
    int unsigned        len;
    int unsigned        beat;
    logic [1:0]         resp;
    longint             ready_at;
    longint             serial;
  } burst_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } wbeat_t;

  beat_t                     mem                [addr_t];
  burst_t                    read_q             [     $];
  burst_t                    write_q            [     $];
  burst_t                    resp_q             [     $];
  wbeat_t                    wbuf               [     $];

  longint                    cycle;
  longint                    serial;
  longint                    r_current;
  longint                    b_current;
  int unsigned               w_beat;
  int unsigned               errors;

  // statistics read by the testbench
  int unsigned               rd_outstanding;
  int unsigned               wr_outstanding;
  int unsigned               rd_outstanding_max;
  int unsigned               wr_outstanding_max;
  int unsigned               ar_count;
  int unsigned               aw_count;
  int unsigned               r_beats;
  int unsigned               w_beats;
  longint                    w_bytes;
  int unsigned               r_interleaves;

  logic        [ID_BITS-1:0] r_last_id;
  logic                      r_mid_burst;

  // previous cycle, for the stability checks
  logic                      ar_wait;
  logic                      aw_wait;
  logic                      w_wait;
  logic        [       63:0] ar_prev;
  logic        [       63:0] aw_prev;
  wbeat_t                    w_prev;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("axi slave: %s", msg);
  endfunction

  function automatic void check_request(string channel, logic [ID_BITS-1:0] id, addr_t addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot);
    if (size != 3'd5 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf(
           "%s id %h: size %0d burst %0d cache %h prot %h", channel, id, size, burst, cache, prot));
    end
    if (len > 8'd15) begin
      fail($sformatf("%s id %h: len %0d over 15", channel, id, len));
    end
    if (addr[4:0] != 5'd0) begin
      fail($sformatf("%s id %h: address %h not beat aligned", channel, id, addr));
    end
    if (int'(addr[11:5]) + int'(len) >= PageBeats) begin
      fail($sformatf("%s id %h: burst at %h len %0d crosses 4 KiB", channel, id, addr, len));
    end
  endfunction

  // oldest burst of every id that is due, preferring the one in progress
  function automatic int pick(bit reads);
    int     due     [$];
    longint current;
    int     size;
    current = reads ? r_current : b_current;
    size = reads ? read_q.size() : resp_q.size();
    for (int i = 0; i < size; i++) begin
      burst_t entry;
      bit     older;
      entry = reads ? read_q[i] : resp_q[i];
      older = 1'b0;
      for (int j = 0; j < i; j++) begin
        if ((reads ? read_q[j].id : resp_q[j].id) == entry.id) begin
          older = 1'b1;
        end
      end
      if (!older && entry.ready_at <= cycle) begin
        due.push_back(i);
      end
    end
    if (due.size() == 0) begin
      return -1;
    end
    foreach (due[k]) begin
      burst_t entry;
      entry = reads ? read_q[due[k]] : resp_q[due[k]];
      if (entry.serial == current && !chance(switch_pct)) begin
        return due[k];
      end
    end
    return due[$urandom_range(due.size()-1)];
  endfunction

  function automatic beat_t read_mem(addr_t addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return pattern(addr);
  endfunction

  // write beats in address order
  function automatic void apply_writes();
    while (write_q.size() > 0 && wbuf.size() > 0) begin
      wbeat_t beat;
      addr_t addr;
      logic [1:0] resp;
      beat = wbuf.pop_front();
      addr = write_q[0].addr + addr_t'(w_beat * BeatBytes);
      if (beat.last != (w_beat == write_q[0].len)) begin
        fail($sformatf(
             "wlast %0d on beat %0d of burst id %h len %0d",
             beat.last,
             w_beat,
             write_q[0].id,
             write_q[0].len
             ));
      end
      resp = resp_of(addr);
      if (resp != Okay) begin
        if (write_q[0].resp == Okay) begin
          write_q[0].resp = resp;
        end
      end else begin
        mem[addr] = merge(read_mem(addr), beat.data, beat.strb);
      end
      if (w_beat == write_q[0].len) begin
        burst_t done;
        done = write_q.pop_front();
        done.ready_at = cycle + longint'($urandom_range(latency_max));
        resp_q.push_back(done);
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      ar_wait = 1'b0;
      aw_wait = 1'b0;
      w_wait = 1'b0;
      r_current = -1;
      b_current = -1;
      r_mid_burst = 1'b0;
      w_beat = 0;
    end else begin
      // stability of the master's channels
      if (ar_wait && (!arvalid_i || ar_prev != {arid_i, araddr_i, arlen_i, arsize_i, arburst_i})) begin
        fail("AR changed before its handshake");
      end
      if (aw_wait && (!awvalid_i || aw_prev != {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i})) begin
        fail("AW changed before its handshake");
      end
      if (w_wait && (!wvalid_i || w_prev != {wdata_i, wstrb_i, wlast_i})) begin
        fail("W changed before its handshake");
      end
      ar_wait = arvalid_i && !arready_o;
      aw_wait = awvalid_i && !awready_o;
      w_wait  = wvalid_i && !wready_o;
      ar_prev = {arid_i, araddr_i, arlen_i, arsize_i, arburst_i};
      aw_prev = {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i};
      w_prev  = {wdata_i, wstrb_i, wlast_i};

      // read address
      if (arvalid_i && arready_o) begin
        burst_t entry;
        check_request("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        entry.id = arid_i;
        entry.addr = araddr_i;
        entry.len = int'(arlen_i);
        entry.beat = 0;
        entry.resp = Okay;
        entry.ready_at = cycle + longint'($urandom_range(latency_max));
        entry.serial = serial++;
        read_q.push_back(entry);
        ar_count++;
        rd_outstanding++;
        if (rd_outstanding > RD_LIMIT) begin
          fail($sformatf("%0d read bursts outstanding", rd_outstanding));
        end
        if (rd_outstanding > rd_outstanding_max) begin
          rd_outstanding_max = rd_outstanding;
        end
      end
      arready_o <= chance(ar_ready_pct);

      // write address and data
      if (awvalid_i && awready_o) begin
        burst_t entry;
        check_request("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
        entry.id = awid_i;
        entry.addr = awaddr_i;
        entry.len = int'(awlen_i);
        entry.beat = 0;
        entry.resp = Okay;
        entry.ready_at = 0;
        entry.serial = serial++;
        write_q.push_back(entry);
        aw_count++;
        wr_outstanding++;
        if (wr_outstanding > WR_LIMIT) begin
          fail($sformatf("%0d write bursts outstanding", wr_outstanding));
        end
        if (wr_outstanding > wr_outstanding_max) begin
          wr_outstanding_max = wr_outstanding;
        end
      end
      if (wvalid_i && wready_o) begin
        wbuf.push_back({wdata_i, wstrb_i, wlast_i});
        w_beats++;
        w_bytes += longint'(popcount(wstrb_i));
      end
      apply_writes();
      awready_o <= chance(aw_ready_pct);
      wready_o  <= chance(w_ready_pct);

      // read data, beats of different ids interleave
      if (rvalid_o && rready_i) begin
        r_beats++;
        if (rlast_o) begin
          rd_outstanding--;
        end
      end
      if (!rvalid_o || rready_i) begin
        int index;
        index = -1;
        if (!r_hold_i && chance(r_valid_pct)) begin
          index = pick(1'b1);
        end
        if (index >= 0) begin
          addr_t addr;
          if (r_mid_burst && read_q[index].id != r_last_id) begin
            r_interleaves++;
          end
          addr = read_q[index].addr + addr_t'(read_q[index].beat * BeatBytes);
          rvalid_o <= 1'b1;
          rid_o    <= read_q[index].id;
          rdata_o  <= read_mem(addr);
          rresp_o  <= resp_of(addr);
          rlast_o  <= (read_q[index].beat == read_q[index].len);
          r_current = read_q[index].serial;
          r_last_id = read_q[index].id;
          if (read_q[index].beat == read_q[index].len) begin
            read_q.delete(index);
          end else begin
            read_q[index].beat++;
          end
          r_mid_burst = 1'b0;
          foreach (read_q[i]) begin
            if (read_q[i].beat != 0) begin
              r_mid_burst = 1'b1;
            end
          end
        end else begin
          rvalid_o <= 1'b0;
          rid_o    <= 'x;
          rdata_o  <= 'x;
          rresp_o  <= 'x;
          rlast_o  <= 1'bx;
        end
      end

      // write responses, in order per id
      if (bvalid_o && bready_i) begin
        wr_outstanding--;
      end
      if (!bvalid_o || bready_i) begin
        int index;
        index = -1;
        if (!b_hold_i && chance(b_valid_pct)) begin
          index = pick(1'b0);
        end
        if (index >= 0) begin
          bvalid_o <= 1'b1;
          bid_o    <= resp_q[index].id;
          bresp_o  <= resp_q[index].resp;
          b_current = resp_q[index].serial;
          resp_q.delete(index);
        end else begin
          bvalid_o <= 1'b0;
          bid_o    <= 'x;
          bresp_o  <= 'x;
        end
      end

      cycle++;
    end
  end

  function automatic bit idle();
    return read_q.size() == 0 && write_q.size() == 0 && resp_q.size() == 0 && wbuf.size() == 0
        && !rvalid_o && !bvalid_o;
  endfunction

endmodule
/* verilator coverage_on */
