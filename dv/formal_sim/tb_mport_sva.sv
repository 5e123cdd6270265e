module tb_mport_sva;

  import hfps_pkg::*;
  import hfps_fv_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned Resets = 4;
  localparam int unsigned Ids = 1 << FvIdBits;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  logic                                        awready = 1'b0;
  logic                                        wready = 1'b0;
  logic                                        bvalid = 1'b0;
  logic       [  FvIdBits-1:0]                 bid = '0;
  logic       [           1:0]                 bresp = '0;
  logic                                        arready = 1'b0;
  logic                                        rvalid = 1'b0;
  logic       [  FvIdBits-1:0]                 rid = '0;
  logic       [FvDataBits-1:0]                 rdata = '0;
  logic       [           1:0]                 rresp = '0;
  logic                                        rlast = 1'b0;
  logic       [   RdPorts-1:0]                 rd_req_valid = '0;
  fv_rd_req_t [   RdPorts-1:0]                 rd_req = '0;
  logic       [   RdPorts-1:0]                 rd_rsp_ready = '0;
  logic       [   WrPorts-1:0]                 wr_req_valid = '0;
  fv_wr_req_t [   WrPorts-1:0]                 wr_req = '0;
  logic       [   WrPorts-1:0]                 wr_dat_valid = '0;
  logic       [   WrPorts-1:0][FvStrbBits-1:0] wr_strb = '0;
  logic       [   WrPorts-1:0]                 wr_last = '0;
  logic                                        smp_active = 1'b0;
  logic       [           1:0]                 err_clear = '0;
  logic                                        pick_r = 1'b0;
  logic                                        pick_w = 1'b0;

  hfps_mport_fv u_mport (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_awready_i    (awready),
      .m_wready_i     (wready),
      .m_bvalid_i     (bvalid),
      .m_bid_i        (bid),
      .m_bresp_i      (bresp),
      .m_arready_i    (arready),
      .m_rvalid_i     (rvalid),
      .m_rid_i        (rid),
      .m_rdata_i      (rdata),
      .m_rresp_i      (rresp),
      .m_rlast_i      (rlast),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_rsp_ready_i (rd_rsp_ready),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_dat_valid_i (wr_dat_valid),
      .wr_strb_i      (wr_strb),
      .wr_last_i      (wr_last),
      .smp_active_i   (smp_active),
      .bld_err_clear_i(err_clear[0]),
      .smp_err_clear_i(err_clear[1]),
      .pick_r_i       (pick_r),
      .pick_w_i       (pick_w)
  );

  bind hfps_mport_fv hfps_mport_sva u_sva (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .r_tracked_fire   (r_tracked_fire),
      .r_tracking_q     (r_tracking_q),
      .r_ahead_q        (r_ahead_q),
      .r_level_q        (r_level_q),
      .r_id_q           (r_id_q),
      .r_data_q         (r_data_q),
      .r_resp_q         (r_resp_q),
      .r_last_q         (r_last_q),
      .rd_rsp_valid     (rd_rsp_valid),
      .rd_rsp           (rd_rsp),
      .rd_count         (3'(dut.rd_count_q)),
      .rd_open_q        (rd_open_q),
      .rd_done          (rd_done),
      .rd_take          (rd_take),
      .rd_pending       (rd_pending),
      .rd_held          (rd_head_valid != '0),
      .err_inflight     (dut.err_inflight),
      .r_ret_valid      (dut.r_ret_valid_q),
      .rd_hit           (dut.rd_hit),
      .rd_passed_q      (rd_passed_q),
      .rd_class_passed_q(rd_class_passed_q),
      .rd_wait_ready_q  (rd_wait_ready_q),
      .rd_req_valid     (rd_head_valid),
      .rd_taken         (rd_taken),
      .wr_rsp_valid     (wr_rsp_valid),
      .wr_rsp           (wr_rsp),
      .b_hs             (b_hs),
      .m_bid            (m_bid_i),
      .m_bresp          (m_bresp_i),
      .wr_count         (3'(dut.wr_count_q)),
      .wr_open_q        (wr_open_q),
      .wr_answer        (wr_answer),
      .wr_port_count    (wr_port_count),
      .wr_port_open_q   (wr_port_open_q),
      .wr_taken         (wr_taken),
      .wr_pending       (wr_pending),
      .wr_held          (wr_head_valid),
      .b_valid          (dut.b_valid_q),
      .wr_hit           (dut.wr_hit),
      .aw_current       (aw_current),
      .aw_hs            (aw_hs),
      .m_awid           (m_awid),
      .m_awaddr         (m_awaddr),
      .m_awlen          (m_awlen),
      .w_id_q           (w_id_q),
      .w_addr_q         (w_addr_q),
      .w_len_q          (w_len_q),
      .w_current        (w_current),
      .w_hs             (w_hs),
      .m_wlast          (m_wlast),
      .w_port           (w_port),
      .w_port_q         (w_port_q),
      .w_beat_q         (w_beat_q),
      .w_seq            (w_seq),
      .bus_seq_q        (bus_seq_q),
      .w_tracking_q     (w_tracking_q),
      .w_done_q         (w_done_q),
      .w_ahead_q        (w_ahead_q),
      .w_pending_q      (w_pending_q),
      .wr_passed_q      (wr_passed_q),
      .wr_class_passed_q(wr_class_passed_q),
      .wr_req_valid     (wr_head_valid),
      .smp_active_i     (smp_active_i),
      .smp_q            (smp_q),
      .cap_armed_q      (cap_armed_q),
      .ing_open_q       (3'(ing_open_q)),
      .bus_err          (bus_err),
      .err_clear        (err_clear),
      .err_match        (err_match),
      .ret_match        (ret_match),
      .clear_held       (clear_held)
  );

  // slave state: beats left of each open read burst per id, open write bursts in address
  // order with their ids, and the count of write bursts whose data has passed
  int unsigned               rd_left       [    Ids] [$];
  int unsigned               wr_open_id    [      $];
  int unsigned               wr_open_index [      $];
  int unsigned               aw_count;
  int unsigned               w_count;

  // handshakes seen at the last edge, and each write client's own bursts
  logic        [RdPorts-1:0] rd_taken_seen;
  logic        [WrPorts-1:0] wr_taken_seen;
  logic        [WrPorts-1:0] wd_seen;
  logic                      r_taken_seen;
  logic                      b_taken_seen;
  int unsigned               client_len    [WrPorts] [$];
  int unsigned               client_beat   [WrPorts];

  // handshakes of the edge, taken before the flops move
  always @(posedge clk_i) begin
    rd_taken_seen = u_mport.rd_accepted;
    wr_taken_seen = u_mport.wr_accepted;
    wd_seen = u_mport.wd_hs;
    r_taken_seen = rvalid && u_mport.m_rready;
    b_taken_seen = bvalid && u_mport.m_bready;
    if (!rst_ni) begin
      for (int p = 0; p < WrPorts; p++) begin
        client_len[p].delete();
        client_beat[p] = 0;
      end
      for (int i = 0; i < Ids; i++) begin
        rd_left[i].delete();
      end
      wr_open_id.delete();
      wr_open_index.delete();
      aw_count = 0;
      w_count  = 0;
    end else begin
      for (int p = 0; p < WrPorts; p++) begin
        if (wr_taken_seen[p]) begin
          client_len[p].push_back(int'(wr_req[p].len));
        end
        if (wd_seen[p]) begin
          if (client_beat[p] == client_len[p][0]) begin
            void'(client_len[p].pop_front());
            client_beat[p] = 0;
          end else begin
            client_beat[p]++;
          end
        end
      end
      if (u_mport.m_arvalid && arready) begin
        rd_left[u_mport.m_arid].push_back(int'(u_mport.m_arlen) + 1);
      end
      if (rvalid && u_mport.m_rready) begin
        rd_left[rid][0]--;
        if (rd_left[rid][0] == 0) begin
          void'(rd_left[rid].pop_front());
        end
      end
      if (u_mport.m_awvalid && awready) begin
        wr_open_id.push_back(int'(u_mport.m_awid));
        wr_open_index.push_back(aw_count);
        aw_count++;
      end
      if (u_mport.m_wvalid && wready && u_mport.m_wlast) begin
        w_count++;
      end
      if (bvalid && u_mport.m_bready) begin
        for (int i = 0; i < wr_open_id.size(); i++) begin
          if (wr_open_id[i] == int'(bid)) begin
            wr_open_id.delete(i);
            wr_open_index.delete(i);
            break;
          end
        end
      end
    end
  end

  // a beat or response stays on the bus until it is taken
  logic r_held;
  logic b_held;
  int unsigned busy_bias;
  int unsigned error_rate;

  assign r_held = rvalid && !r_taken_seen;
  assign b_held = bvalid && !b_taken_seen;

  task automatic drive_slave();
    int unsigned ready_ids [$];
    int unsigned answerable[$];

    arready <= ($urandom_range(0, 99) >= busy_bias);
    awready <= ($urandom_range(0, 99) >= busy_bias);
    wready  <= ($urandom_range(0, 99) >= busy_bias);

    if (!r_held) begin
      for (int i = 0; i < Ids; i++) begin
        if (rd_left[i].size() != 0) begin
          ready_ids.push_back(i);
        end
      end
      if (ready_ids.size() != 0 && $urandom_range(0, 99) >= busy_bias / 2) begin
        int unsigned id;
        id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
        rvalid <= 1'b1;
        rid    <= FvIdBits'(id);
        rdata  <= FvDataBits'($urandom);
        rresp  <= ($urandom_range(0, 999) < error_rate) ? 2'($urandom_range(2, 3)) : 2'b00;
        rlast  <= (rd_left[id][0] == 1);
      end else begin
        rvalid <= 1'b0;
      end
    end

    // a write is answered once its data has passed, in order per id
    if (!b_held) begin
      for (int i = 0; i < wr_open_id.size(); i++) begin
        logic older;
        older = 1'b0;
        for (int j = 0; j < i; j++) begin
          older = older || (wr_open_id[j] == wr_open_id[i]);
        end
        if (!older && wr_open_index[i] < w_count) begin
          answerable.push_back(wr_open_id[i]);
        end
      end
      if (answerable.size() != 0 && $urandom_range(0, 99) >= busy_bias / 2) begin
        bvalid <= 1'b1;
        bid    <= FvIdBits'(answerable[$urandom_range(0, answerable.size() - 1)]);
        bresp  <= ($urandom_range(0, 999) < error_rate) ? 2'($urandom_range(2, 3)) : 2'b00;
      end else begin
        bvalid <= 1'b0;
      end
    end
  endtask

  // a beat-aligned start that leaves room for four beats in the 4 KiB page
  function automatic logic [FvAddrBits-1:0] burst_addr();
    return FvAddrBits'($urandom_range(0, 4088)) & ~FvAddrBits'(1);
  endfunction

  // clients hold each request until it is taken
  task automatic drive_clients();
    for (int p = 0; p < RdPorts; p++) begin
      if (!rd_req_valid[p] || rd_taken_seen[p]) begin
        rd_req_valid[p] <= ($urandom_range(0, 99) >= busy_bias);
        rd_req[p].addr  <= burst_addr();
        rd_req[p].len   <= LenBits'($urandom_range(0, 3));
        rd_req[p].id    <= FvLidBits'($urandom);
      end
      rd_rsp_ready[p] <= ($urandom_range(0, 99) >= busy_bias / 2);
    end
    for (int p = 0; p < WrPorts; p++) begin
      if (!wr_req_valid[p] || wr_taken_seen[p]) begin
        wr_req_valid[p] <= ($urandom_range(0, 99) >= busy_bias);
        wr_req[p].addr  <= burst_addr();
        wr_req[p].len   <= LenBits'($urandom_range(0, 2));
        wr_req[p].id    <= FvLidBits'($urandom);
      end
      // data only for a burst whose address was taken, counting the beat that leaves at this edge
      if (!wr_dat_valid[p] || wd_seen[p]) begin
        wr_dat_valid[p] <= client_len[p].size() != 0 && ($urandom_range(0, 99) >= busy_bias / 2);
        wr_strb[p]      <= FvStrbBits'($urandom);
      end
      wr_last[p] <= client_len[p].size() != 0 && client_beat[p] == client_len[p][0];
    end
    err_clear <= {($urandom_range(0, 49) == 0), ($urandom_range(0, 49) == 0)};
    // the sample slot holds a job for long stretches, and the ingest port asks often
    if ($urandom_range(0, 99) == 0) begin
      smp_active <= !smp_active;
    end
    pick_r <= ($urandom_range(0, 3) == 0);
    pick_w <= ($urandom_range(0, 3) == 0);
  endtask

  initial begin
    int unsigned missed;

    for (int unsigned run = 0; run < Resets; run++) begin
      @(negedge clk_i);
      rst_ni       <= 1'b0;
      rvalid       <= 1'b0;
      bvalid       <= 1'b0;
      rd_req_valid <= '0;
      wr_req_valid <= '0;
      wr_dat_valid <= '0;
      err_clear    <= '0;
      smp_active   <= 1'b0;
      repeat (2) @(negedge clk_i);
      rst_ni <= 1'b1;
      for (int unsigned cycle = 0; cycle < Cycles / Resets; cycle++) begin
        if (cycle % 500 == 0) begin
          busy_bias  = $urandom_range(0, 70);
          error_rate = $urandom_range(0, 50);
        end
        @(negedge clk_i);
        drive_slave();
        drive_clients();
      end
    end

    missed = u_mport.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
