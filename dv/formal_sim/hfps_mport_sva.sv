module hfps_mport_sva
  import hfps_pkg::*;
  import hfps_fv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // reads
    input logic                             r_tracked_fire,
    input logic                             r_tracking_q,
    input logic       [           1:0]      r_ahead_q,
    input logic       [           1:0]      r_level_q,
    input logic       [  FvIdBits-1:0]      r_id_q,
    input logic       [FvDataBits-1:0]      r_data_q,
    input logic       [           1:0]      r_resp_q,
    input logic                             r_last_q,
    input logic       [   RdPorts-1:0]      rd_rsp_valid,
    input fv_rd_rsp_t                       rd_rsp,
    input logic       [           2:0]      rd_count,
    input logic       [           2:0]      rd_open_q,
    input logic                             rd_done,
    input logic                             rd_take,
    input logic                             rd_pending,
    input logic                             rd_held,
    input logic                             err_inflight,
    input logic                             r_ret_valid,
    input logic                             rd_hit,
    input logic       [   RdPorts-1:0][2:0] rd_passed_q,
    input logic       [   RdPorts-1:0][2:0] rd_class_passed_q,
    input logic       [   RdPorts-1:0][2:0] rd_wait_ready_q,
    input logic       [   RdPorts-1:0]      rd_req_valid,
    input logic       [   RdPorts-1:0]      rd_taken,

    // writes
    input logic       [   WrPorts-1:0]      wr_rsp_valid,
    input fv_wr_rsp_t                       wr_rsp,
    input logic                             b_hs,
    input logic       [  FvIdBits-1:0]      m_bid,
    input logic       [           1:0]      m_bresp,
    input logic       [           2:0]      wr_count,
    input logic       [           2:0]      wr_open_q,
    input logic                             wr_answer,
    input logic       [   WrPorts-1:0][2:0] wr_port_count,
    input logic       [   WrPorts-1:0][2:0] wr_port_open_q,
    input logic       [   WrPorts-1:0]      wr_taken,
    input logic       [   WrPorts-1:0]      wr_pending,
    input logic       [   WrPorts-1:0]      wr_held,
    input logic                             b_valid,
    input logic                             wr_hit,
    input logic                             aw_current,
    input logic                             aw_hs,
    input logic       [  FvIdBits-1:0]      m_awid,
    input logic       [FvAddrBits-1:0]      m_awaddr,
    input logic       [           7:0]      m_awlen,
    input logic       [  FvIdBits-1:0]      w_id_q,
    input logic       [FvAddrBits-1:0]      w_addr_q,
    input logic       [   LenBits-1:0]      w_len_q,
    input logic                             w_current,
    input logic                             w_hs,
    input logic                             m_wlast,
    input logic       [           1:0]      w_port,
    input logic       [           1:0]      w_port_q,
    input logic       [   LenBits-1:0]      w_beat_q,
    input logic       [           2:0]      w_seq,
    input logic       [   WrPorts-1:0][2:0] bus_seq_q,
    input logic                             w_tracking_q,
    input logic                             w_done_q,
    input logic       [           3:0]      w_ahead_q,
    input logic       [           3:0]      w_pending_q,
    input logic       [   WrPorts-1:0][2:0] wr_passed_q,
    input logic       [   WrPorts-1:0][2:0] wr_class_passed_q,
    input logic       [   WrPorts-1:0]      wr_req_valid,

    // sample slot priority and the ingest cap
    input logic       smp_active_i,
    input logic       smp_q,
    input logic       cap_armed_q,
    input logic [2:0] ing_open_q,

    // errors, one capture per slot
    input bus_err_t [1:0] bus_err,
    input logic     [1:0] err_clear,
    input logic     [1:0] err_match,
    input logic     [1:0] ret_match,
    input logic     [1:0] clear_held
);

  import formal_sim_pkg::*;

  localparam int unsigned RdLimit = CFG_MPORT.rd_outstanding;
  localparam int unsigned WrLimit = CFG_MPORT.wr_outstanding;
  localparam int unsigned Slots = 2;
  localparam int unsigned IngestLimit = 2;
  localparam logic [RdPorts-1:0] RdSample =
      (RdPorts'(1) << RdPortCache) | (RdPorts'(1) << RdPortReadback);
  localparam logic [WrPorts-1:0] WrSample =
      (WrPorts'(1) << WrPortCache) | (WrPorts'(1) << WrPortOut);

  // read routing
  a_rd_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_tracked_fire |-> rd_rsp_valid == rd_ports_of(
      r_id_q[FvIdBits-1-:FvClientBits]
  ) && rd_rsp.id == r_id_q[FvLidBits-1:0] && rd_rsp.data == r_data_q && rd_rsp.resp == r_resp_q &&
      rd_rsp.last == r_last_q)
  else fail("a_rd_route");
  a_rd_tracked_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_tracking_q |-> r_ahead_q < r_level_q)
  else fail("a_rd_tracked_inside");
  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_rsp_valid))
  else fail("a_rd_onehot");

  // outstanding reads
  a_rd_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count == rd_open_q)
  else fail("a_rd_count");
  a_rd_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_open_q <= 3'(RdLimit))
  else fail("a_rd_limit");
  a_rd_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_pending == (rd_open_q != '0 || rd_held || err_inflight))
  else fail("a_rd_pending");
  a_rd_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done |-> rd_open_q != '0 || rd_take)
  else fail("a_rd_no_underflow");
  a_r_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_ret_valid |-> rd_hit)
  else fail("a_r_tracked");

  // write responses
  a_wr_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_rsp_valid))
  else fail("a_wr_onehot");
  a_b_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_hs |=> wr_rsp_valid == wr_ports_of(
      $past(m_bid[FvIdBits-1-:FvClientBits])
  ))
  else fail("a_b_route");
  a_b_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_hs |=> wr_rsp.id == $past(
      m_bid[FvLidBits-1:0]
  ) && wr_rsp.resp == $past(
      m_bresp
  ))
  else fail("a_b_fields");
  a_b_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_hs |=> wr_rsp_valid == '0)
  else fail("a_b_quiet");

  // outstanding writes
  a_wr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count == wr_open_q)
  else fail("a_wr_count");
  a_wr_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_open_q <= 3'(WrLimit))
  else fail("a_wr_limit");
  a_wr_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_answer |-> wr_open_q != '0)
  else fail("a_wr_no_underflow");
  a_b_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> wr_hit)
  else fail("a_b_tracked");

  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_port
    a_wr_port_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_port_count[p] == wr_port_open_q[p])
    else fail("a_wr_port_count");
    a_wr_port_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid[p] |-> wr_port_open_q[p] != '0 || wr_taken[p])
    else fail("a_wr_port_no_underflow");
    a_wr_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_pending[p] == (wr_port_open_q[p] != '0 || wr_held[p] || err_inflight))
    else fail("a_wr_pending");
    a_wr_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_passed_q[p] <= 3'(WrPorts - 1))
    else fail("a_wr_fair");
    a_wr_class_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_class_passed_q[p] <= 3'd1)
    else fail("a_wr_class_fair");
  end

  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_port
    a_rd_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_passed_q[p] <= 3'(RdPorts - 1))
    else fail("a_rd_fair");
    a_rd_class_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_class_passed_q[p] <= 3'd1)
    else fail("a_rd_class_fair");
    a_rd_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_wait_ready_q[p] <= 3'(RdPorts - 1))
    else fail("a_rd_progress");
  end

  // write address and data order
  a_aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_current && aw_hs |-> m_awid == w_id_q && m_awaddr == w_addr_q && m_awlen == 8'(w_len_q))
  else fail("a_aw_order");
  a_w_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_current && w_hs |-> w_port == w_port_q && w_beat_q <= w_len_q
                       && m_wlast == (w_beat_q == w_len_q))
  else fail("a_w_port");
  a_w_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_hs |-> int'(w_port) < WrPorts && w_seq == bus_seq_q[w_port])
  else fail("a_w_seq");
  a_w_tracked_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_tracking_q && !w_done_q |-> w_ahead_q < w_pending_q)
  else fail("a_w_tracked_inside");

  // sample slot first, the priority taken one cycle after smp_active
  a_rd_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_q && (rd_req_valid & RdSample) != '0 |-> (rd_taken & ~RdSample) == '0)
  else fail("a_rd_prio");
  a_wr_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_q && (wr_req_valid & WrSample) != '0 |-> (wr_taken & ~WrSample) == '0)
  else fail("a_wr_prio");

  // at most IngestLimit ingest bursts while smp_active stays high
  a_ingest_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_active_i [* 2] ##0 ing_open_q <= 3'(IngestLimit) |=> ing_open_q <= 3'(IngestLimit))
  else fail("a_ingest_cap");
  a_ingest_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_armed_q |-> ing_open_q <= 3'(IngestLimit))
  else fail("a_ingest_armed");
  a_ingest_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_q && rd_taken[RdPortIngest] |-> ing_open_q < 3'(IngestLimit))
  else fail("a_ingest_take");

  // error capture of each slot
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_err_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_err[s].valid && !err_clear[s] |=> bus_err[s] == $past(
        bus_err[s]
    ))
    else fail("a_err_hold");
    a_err_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bus_err[s].valid |-> err_match[s])
    else fail("a_err_first");
    a_err_retired :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bus_err[s].valid |-> ret_match[s])
    else fail("a_err_retired");
  end

  // triggers
  string names[] = '{
      "rd_route",
      "rd_full",
      "rd_fair",
      "b_route",
      "wr_full",
      "aw_order",
      "w_port_last",
      "wr_fair",
      "bld_err_capture",
      "smp_err_capture",
      "err_hold",
      "rd_progress",
      "err_clear_held",
      "rd_prio",
      "wr_prio",
      "ingest_cap",
      "rd_class_fair",
      "wr_class_fair",
      "err_other_clear"
  };
  int unsigned hits[19] = '{default: 0};
  logic [1:0] err_valid_q;

  always_ff @(posedge clk_i) begin
    err_valid_q <= {bus_err[1].valid, bus_err[0].valid};
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(r_tracked_fire && r_level_q == 2'd2);
      hits[1] <= hits[1] + int'(rd_open_q == 3'(RdLimit) && rd_done);
      hits[2] <= hits[2] + int'(rd_passed_q != '0);
      hits[3] <= hits[3] + int'(wr_answer && wr_port_open_q[WrPortOut] >= 3'd2);
      hits[4] <= hits[4] + int'(wr_open_q == 3'(WrLimit) && wr_answer);
      hits[5] <= hits[5] + int'(aw_current && aw_hs);
      hits[6] <= hits[6] + int'(w_current && w_hs && m_wlast && w_beat_q != '0);
      hits[7] <= hits[7] + int'(wr_passed_q != '0);
      hits[8] <= hits[8] + int'(bus_err[0].valid && !err_valid_q[0]);
      hits[9] <= hits[9] + int'(bus_err[1].valid && !err_valid_q[1]);
      hits[10] <= hits[10] + int'(bus_err[0].valid && !err_clear[0] || bus_err[1].valid
                                  && !err_clear[1]);
      hits[11] <= hits[11] + int'(rd_wait_ready_q != '0);
      hits[12] <= hits[12] + int'(clear_held != '0);
      hits[13] <= hits[13] + int'(smp_q && (rd_req_valid & ~RdSample) != '0
                                  && (rd_taken & RdSample) != '0);
      hits[14] <= hits[14] + int'(smp_q && (wr_req_valid & ~WrSample) != '0
                                  && (wr_taken & WrSample) != '0);
      hits[15] <= hits[15] + int'(cap_armed_q && ing_open_q == 3'(IngestLimit)
                                  && rd_req_valid[RdPortIngest]);
      hits[16] <= hits[16] + int'(rd_class_passed_q != '0);
      hits[17] <= hits[17] + int'(wr_class_passed_q != '0);
      hits[18] <= hits[18] + int'(bus_err[0].valid && err_clear[1] || bus_err[1].valid
                                  && err_clear[0]);
    end
  end

  function automatic int unsigned missed();
    return report("mport", names, hits);
  endfunction

endmodule
