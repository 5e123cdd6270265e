module hfps_mport_fv
  import hfps_pkg::*;
  import hfps_fv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // bus slave
    input logic                  m_awready_i,
    input logic                  m_wready_i,
    input logic                  m_bvalid_i,
    input logic [  FvIdBits-1:0] m_bid_i,
    input logic [           1:0] m_bresp_i,
    input logic                  m_arready_i,
    input logic                  m_rvalid_i,
    input logic [  FvIdBits-1:0] m_rid_i,
    input logic [FvDataBits-1:0] m_rdata_i,
    input logic [           1:0] m_rresp_i,
    input logic                  m_rlast_i,

    // clients
    input logic       [RdPorts-1:0]                 rd_req_valid_i,
    input fv_rd_req_t [RdPorts-1:0]                 rd_req_i,
    input logic       [RdPorts-1:0]                 rd_rsp_ready_i,
    input logic       [WrPorts-1:0]                 wr_req_valid_i,
    input fv_wr_req_t [WrPorts-1:0]                 wr_req_i,
    input logic       [WrPorts-1:0]                 wr_dat_valid_i,
    input logic       [WrPorts-1:0][FvStrbBits-1:0] wr_strb_i,
    input logic       [WrPorts-1:0]                 wr_last_i,
    input logic                                     smp_active_i,
    input logic                                     bld_err_clear_i,
    input logic                                     smp_err_clear_i,

    // choice of the tracked read beat and write burst
    input logic pick_r_i,
    input logic pick_w_i
);

  localparam int unsigned RdLimit = CFG_MPORT.rd_outstanding;
  localparam int unsigned WrLimit = CFG_MPORT.wr_outstanding;
  localparam int unsigned PortBits = 2;
  localparam int unsigned SeqBits = 3;
  localparam int unsigned Slots = 2;

  // a cap below the read limit of this configuration, so that the cap can bind
  localparam int unsigned IngestLimit = 2;
  localparam int unsigned MaxWrLen = 2;

  // a run that checks one direction ties the other one off
`ifdef FV_READ
  localparam bit ReadsOn = 1'b1;
  localparam bit WritesOn = 1'b0;
`elsif FV_WRITE
  localparam bit ReadsOn = 1'b0;
  localparam bit WritesOn = 1'b1;
`else
  localparam bit ReadsOn = 1'b1;
  localparam bit WritesOn = 1'b1;
`endif

  typedef logic [FvIdBits-1:0] id_t;
  typedef logic [FvClientBits-1:0] client_t;

  // slot 0 is the build slot, slot 1 the sample slot, and client 0 is in neither
  function automatic logic in_slot(int unsigned slot, client_t client);
    case (client)
      client_t'(ClientIngest), client_t'(ClientBuild): return slot == 0;
      client_t'(ClientCacheFill), client_t'(ClientCacheWb), client_t'(ClientOut),
      client_t'(ClientReadback):
      return slot == 1;
      default: return 1'b0;
    endcase
  endfunction

  localparam logic [RdPorts-1:0] RdSample =
      (RdPorts'(1) << RdPortCache) | (RdPorts'(1) << RdPortReadback);
  localparam logic [WrPorts-1:0] WrSample =
      (WrPorts'(1) << WrPortCache) | (WrPorts'(1) << WrPortOut);

  // bus
  logic                             m_awvalid;
  id_t                              m_awid;
  logic       [FvAddrBits-1:0]      m_awaddr;
  logic       [           7:0]      m_awlen;
  logic                             m_wvalid;
  logic       [FvDataBits-1:0]      m_wdata;
  logic       [FvStrbBits-1:0]      m_wstrb;
  logic                             m_wlast;
  logic                             m_bready;
  logic                             m_arvalid;
  id_t                              m_arid;
  logic       [FvAddrBits-1:0]      m_araddr;
  logic       [           7:0]      m_arlen;
  logic                             m_rready;

  // clients
  logic       [   RdPorts-1:0]      rd_req_ready;
  logic       [   RdPorts-1:0]      rd_rsp_valid;
  fv_rd_rsp_t                       rd_rsp;
  logic       [   WrPorts-1:0]      wr_req_ready;
  fv_wr_dat_t [   WrPorts-1:0]      wr_dat;
  logic       [   WrPorts-1:0]      wr_dat_ready;
  logic       [   WrPorts-1:0]      wr_rsp_valid;
  fv_wr_rsp_t                       wr_rsp;
  bus_err_t   [     Slots-1:0]      bus_err;
  logic       [     Slots-1:0]      err_clear;
  logic                             rd_pending;
  logic       [   WrPorts-1:0]      wr_pending;
  logic       [     Slots-1:0]      rd_beat;
  logic       [     Slots-1:0][1:0] wr_bytes;
  logic       [     Slots-1:0]      slot_idle;
  logic                             busy;

  assign err_clear = {smp_err_clear_i, bld_err_clear_i};

  logic [RdPorts-1:0] rd_req_valid;
  logic               m_rvalid;
  logic [WrPorts-1:0] wr_req_valid;
  logic [WrPorts-1:0] wr_dat_valid;
  logic               m_bvalid;

  assign rd_req_valid = ReadsOn ? rd_req_valid_i : '0;
  assign m_rvalid = ReadsOn && m_rvalid_i;
  assign wr_req_valid = WritesOn ? wr_req_valid_i : '0;
  assign wr_dat_valid = WritesOn ? wr_dat_valid_i : '0;
  assign m_bvalid = WritesOn && m_bvalid_i;

  /* verilator lint_off PINCONNECTEMPTY */
  hfps_mport #(
      .CFG         (CFG_MPORT),
      .rd_req_t    (fv_rd_req_t),
      .rd_rsp_t    (fv_rd_rsp_t),
      .wr_req_t    (fv_wr_req_t),
      .wr_dat_t    (fv_wr_dat_t),
      .wr_rsp_t    (fv_wr_rsp_t),
      .INGEST_LIMIT(IngestLimit)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_awvalid_o    (m_awvalid),
      .m_awready_i    (m_awready_i),
      .m_awid_o       (m_awid),
      .m_awaddr_o     (m_awaddr),
      .m_awlen_o      (m_awlen),
      .m_awsize_o     (),
      .m_awburst_o    (),
      .m_awcache_o    (),
      .m_awprot_o     (),
      .m_wvalid_o     (m_wvalid),
      .m_wready_i     (m_wready_i),
      .m_wdata_o      (m_wdata),
      .m_wstrb_o      (m_wstrb),
      .m_wlast_o      (m_wlast),
      .m_bvalid_i     (m_bvalid),
      .m_bready_o     (m_bready),
      .m_bid_i        (m_bid_i),
      .m_bresp_i      (m_bresp_i),
      .m_arvalid_o    (m_arvalid),
      .m_arready_i    (m_arready_i),
      .m_arid_o       (m_arid),
      .m_araddr_o     (m_araddr),
      .m_arlen_o      (m_arlen),
      .m_arsize_o     (),
      .m_arburst_o    (),
      .m_arcache_o    (),
      .m_arprot_o     (),
      .m_rvalid_i     (m_rvalid),
      .m_rready_o     (m_rready),
      .m_rid_i        (m_rid_i),
      .m_rdata_i      (m_rdata_i),
      .m_rresp_i      (m_rresp_i),
      .m_rlast_i      (m_rlast_i),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req_i),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_ready_i (rd_rsp_ready_i),
      .rd_rsp_o       (rd_rsp),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req_i),
      .wr_dat_valid_i (wr_dat_valid),
      .wr_dat_ready_o (wr_dat_ready),
      .wr_dat_i       (wr_dat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .smp_active_i   (smp_active_i),
      .bld_err_clear_i(bld_err_clear_i),
      .smp_err_clear_i(smp_err_clear_i),
      .bld_bus_err_o  (bus_err[0]),
      .smp_bus_err_o  (bus_err[1]),
      .rd_pending_o   (rd_pending),
      .wr_pending_o   (wr_pending),
      .rd_beat_bld_o  (rd_beat[0]),
      .rd_beat_smp_o  (rd_beat[1]),
      .wr_bytes_bld_o (wr_bytes[0]),
      .wr_bytes_smp_o (wr_bytes[1]),
      .idle_o         (),
      .bld_idle_o     (slot_idle[0]),
      .smp_idle_o     (slot_idle[1]),
      .busy_o         (busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // handshakes
  logic               aw_hs;
  logic               w_hs;
  logic               ar_hs;
  logic               r_hs;
  logic [RdPorts-1:0] rd_accepted;
  logic [RdPorts-1:0] rd_head_valid;
  logic [RdPorts-1:0] rd_taken;
  logic               rd_take;
  logic               rd_fire;
  logic               rd_done;
  logic [WrPorts-1:0] wr_accepted;
  logic [WrPorts-1:0] wr_head_valid;
  logic [WrPorts-1:0] wr_taken;
  logic               wr_take;
  logic [WrPorts-1:0] wd_hs;
  logic               wr_answer;
  logic               b_hs;

  assign aw_hs = m_awvalid && m_awready_i;
  assign w_hs = m_wvalid && m_wready_i;
  assign ar_hs = m_arvalid && m_arready_i;
  assign r_hs = m_rvalid && m_rready;
  // the clients hand requests to their slices, and the arbiters take them from the slice outputs
  assign rd_accepted = rd_req_valid & rd_req_ready;
  assign rd_head_valid = dut.rd_head_valid;
  assign rd_taken = dut.rd_taken;
  assign rd_take = rd_taken != '0;
  assign rd_fire = (rd_rsp_valid & rd_rsp_ready_i) != '0;
  assign rd_done = rd_fire && rd_rsp.last;
  assign wr_accepted = wr_req_valid & wr_req_ready;
  assign wr_head_valid = dut.wr_head_valid;
  assign wr_taken = dut.wr_taken;
  assign wr_take = wr_taken != '0;
  assign wd_hs = wr_dat_valid & wr_dat_ready;
  assign wr_answer = wr_rsp_valid != '0;
  assign b_hs = m_bvalid && m_bready;

  // write data carry their port and a running count of the port's beats
  logic [WrPorts-1:0][SeqBits-1:0] seq_q;

  always_comb begin
    for (int unsigned p = 0; p < WrPorts; p++) begin
      wr_dat[p].data = FvDataBits'({seq_q[p], PortBits'(p)});
      wr_dat[p].strb = wr_strb_i[p];
      wr_dat[p].last = wr_last_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      for (int unsigned p = 0; p < WrPorts; p++) begin
        if (wd_hs[p]) begin
          seq_q[p] <= seq_q[p] + 1'b1;
        end
      end
    end
  end

  // previous cycle
  logic       [            RdPorts-1:0]                 rd_wait_q;
  fv_rd_req_t [            RdPorts-1:0]                 rd_req_q;
  logic       [            WrPorts-1:0]                 wr_wait_q;
  fv_wr_req_t [            WrPorts-1:0]                 wr_req_q;
  logic       [            WrPorts-1:0]                 wd_wait_q;
  logic       [            WrPorts-1:0][FvStrbBits-1:0] wr_strb_q;
  logic                                                 r_wait_q;
  logic                                                 b_wait_q;
  logic       [           FvIdBits+1:0]                 b_resp_q;
  logic       [FvIdBits+FvDataBits+2:0]                 r_beat_q;
  logic                                                 b_q;
  id_t                                                  bid_q;
  logic       [                    1:0]                 bresp_q;

  always_ff @(posedge clk_i) begin
    rd_wait_q <= rd_req_valid & ~rd_req_ready;
    rd_req_q  <= rd_req_i;
    wr_wait_q <= wr_req_valid & ~wr_req_ready;
    wr_req_q  <= wr_req_i;
    wd_wait_q <= wr_dat_valid & ~wr_dat_ready;
    wr_strb_q <= wr_strb_i;
    r_wait_q  <= m_rvalid && !m_rready;
    r_beat_q  <= {m_rid_i, m_rdata_i, m_rresp_i, m_rlast_i};
    b_wait_q  <= m_bvalid && !m_bready;
    b_resp_q  <= {m_bid_i, m_bresp_i};
    b_q       <= b_hs;
    bid_q     <= m_bid_i;
    bresp_q   <= m_bresp_i;
  end

  // clients and slave hold a request until it is taken
  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_env
    m_rd_req_hold :
    assume property (@(posedge clk_i) !live_q || !rd_wait_q[p]
        || (rd_req_valid[p] && rd_req_i[p] == rd_req_q[p]));
  end

  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_env
    m_wr_req_hold :
    assume property (@(posedge clk_i) !live_q || !wr_wait_q[p]
        || (wr_req_valid[p] && wr_req_i[p] == wr_req_q[p]));
    m_wr_dat_hold :
    assume property (@(posedge clk_i) !live_q || !wd_wait_q[p]
        || (wr_dat_valid[p] && wr_strb_i[p] == wr_strb_q[p]));
    m_wr_len :
    assume property (@(posedge clk_i) wr_req_i[p].len <= LenBits'(MaxWrLen));
  end

  m_r_hold :
  assume property (@(posedge clk_i) !live_q || !r_wait_q
      || (m_rvalid && {m_rid_i, m_rdata_i, m_rresp_i, m_rlast_i} == r_beat_q));
  m_b_hold :
  assume property (@(posedge clk_i) !live_q || !b_wait_q
      || (m_bvalid && {m_bid_i, m_bresp_i} == b_resp_q));

  // the slave answers only bursts it has accepted, per id
  localparam int unsigned LocalIds = 1 << FvLidBits;

  logic [RdPorts*LocalIds-1:0][2:0] ar_open_q;
  logic [WrPorts*LocalIds-1:0][2:0] aw_open_q;

  function automatic logic [RdPorts*LocalIds-1:0] rd_id_hit(id_t id);
    logic [RdPorts*LocalIds-1:0] hit;
    for (int unsigned p = 0; p < RdPorts; p++) begin
      for (int unsigned l = 0; l < LocalIds; l++) begin
        hit[p*LocalIds+l] = id == {rd_client_of(p), FvLidBits'(l)};
      end
    end
    return hit;
  endfunction

  function automatic logic [WrPorts*LocalIds-1:0] wr_id_hit(id_t id);
    logic [WrPorts*LocalIds-1:0] hit;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      for (int unsigned l = 0; l < LocalIds; l++) begin
        hit[p*LocalIds+l] = id == {wr_client_of(p), FvLidBits'(l)};
      end
    end
    return hit;
  endfunction

  logic [RdPorts*LocalIds-1:0] ar_hit;
  logic [RdPorts*LocalIds-1:0] r_hit;
  logic [WrPorts*LocalIds-1:0] aw_hit;
  logic [WrPorts*LocalIds-1:0] b_hit;
  logic                        r_open;
  logic                        b_open;

  assign ar_hit = rd_id_hit(m_arid);
  assign r_hit  = rd_id_hit(m_rid_i);
  assign aw_hit = wr_id_hit(m_awid);
  assign b_hit  = wr_id_hit(m_bid_i);

  always_comb begin
    r_open = 1'b0;
    b_open = 1'b0;
    for (int unsigned i = 0; i < RdPorts * LocalIds; i++) begin
      r_open = r_open || (r_hit[i] && ar_open_q[i] != '0);
    end
    for (int unsigned i = 0; i < WrPorts * LocalIds; i++) begin
      b_open = b_open || (b_hit[i] && aw_open_q[i] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_open_q <= '0;
      aw_open_q <= '0;
    end else begin
      for (int unsigned i = 0; i < RdPorts * LocalIds; i++) begin
        ar_open_q[i] <= ar_open_q[i] + 3'(ar_hs && ar_hit[i]) - 3'(r_hs && m_rlast_i && r_hit[i]);
      end
      for (int unsigned i = 0; i < WrPorts * LocalIds; i++) begin
        aw_open_q[i] <= aw_open_q[i] + 3'(aw_hs && aw_hit[i]) - 3'(b_hs && b_hit[i]);
      end
    end
  end

  m_r_open :
  assume property (@(posedge clk_i) !m_rvalid || r_open);
  m_b_open :
  assume property (@(posedge clk_i) !m_bvalid || b_open);

  // outstanding bursts as the clients see them
  logic [2:0] rd_open_q;
  logic [2:0] wr_open_q;
  logic [WrPorts-1:0][2:0] wr_port_open_q;
  logic [WrPorts-1:0][2:0] wr_port_count;

  always_comb begin
    for (int unsigned p = 0; p < WrPorts; p++) begin
      wr_port_count[p] = 3'(dut.wr_port_count_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q      <= '0;
      wr_open_q      <= '0;
      wr_port_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_q + 3'(rd_take) - 3'(rd_done);
      wr_open_q <= wr_open_q + 3'(wr_take) - 3'(wr_answer);
      for (int unsigned p = 0; p < WrPorts; p++) begin
        wr_port_open_q[p] <= wr_port_open_q[p] + 3'(wr_taken[p]) - 3'(wr_rsp_valid[p]);
      end
    end
  end

  // tracked read beat, from the bus to its client
  logic [           1:0] r_level_q;
  logic                  r_tracking_q;
  logic [           1:0] r_ahead_q;
  id_t                   r_id_q;
  logic [FvDataBits-1:0] r_data_q;
  logic [           1:0] r_resp_q;
  logic                  r_last_q;
  logic                  r_tracked_fire;

  assign r_tracked_fire = r_tracking_q && rd_fire && r_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_level_q    <= '0;
      r_tracking_q <= 1'b0;
      r_ahead_q    <= '0;
    end else begin
      r_level_q <= r_level_q + 2'(r_hs) - 2'(rd_fire);
      if (!r_tracking_q) begin
        if (r_hs && pick_r_i) begin
          r_tracking_q <= 1'b1;
          r_ahead_q    <= r_level_q - 2'(rd_fire);
        end
      end else if (rd_fire) begin
        if (r_ahead_q == '0) begin
          r_tracking_q <= 1'b0;
        end else begin
          r_ahead_q <= r_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!r_tracking_q && r_hs && pick_r_i) begin
      r_id_q   <= m_rid_i;
      r_data_q <= m_rdata_i;
      r_resp_q <= m_rresp_i;
      r_last_q <= m_rlast_i;
    end
  end

  // tracked write burst, from its client's request to the bus
  logic       [           3:0] w_pending_q;
  logic       [           3:0] aw_pending_q;
  logic                        w_tracking_q;
  logic                        w_done_q;
  logic                        aw_done_q;
  logic       [           3:0] w_ahead_q;
  logic       [           3:0] aw_ahead_q;
  logic       [  PortBits-1:0] w_port_q;
  id_t                         w_id_q;
  logic       [FvAddrBits-1:0] w_addr_q;
  logic       [   LenBits-1:0] w_len_q;
  logic       [   LenBits-1:0] w_beat_q;
  logic       [  PortBits-1:0] take_port;
  id_t                         take_id;
  fv_wr_req_t                  take_req;
  logic                        w_current;
  logic                        aw_current;
  logic                        w_start;

  always_comb begin
    take_port = '0;
    take_id   = '0;
    take_req  = '0;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_taken[p]) begin
        take_port = PortBits'(p);
        take_id   = {wr_client_of(p), dut.wr_head[p].id};
        take_req  = dut.wr_head[p];
      end
    end
  end

  assign w_start = !w_tracking_q && wr_take && pick_w_i;
  assign w_current = w_tracking_q && !w_done_q && w_ahead_q == '0;
  assign aw_current = w_tracking_q && !aw_done_q && aw_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_pending_q  <= '0;
      aw_pending_q <= '0;
      w_beat_q     <= '0;
      w_tracking_q <= 1'b0;
      w_done_q     <= 1'b0;
      aw_done_q    <= 1'b0;
      w_ahead_q    <= '0;
      aw_ahead_q   <= '0;
    end else begin
      w_pending_q  <= w_pending_q + 4'(wr_take) - 4'(w_hs && m_wlast);
      aw_pending_q <= aw_pending_q + 4'(wr_take) - 4'(aw_hs);
      if (w_hs) begin
        w_beat_q <= m_wlast ? '0 : w_beat_q + 1'b1;
      end

      if (w_start) begin
        w_tracking_q <= 1'b1;
        w_done_q     <= 1'b0;
        aw_done_q    <= 1'b0;
        w_ahead_q    <= w_pending_q - 4'(w_hs && m_wlast);
        aw_ahead_q   <= aw_pending_q - 4'(aw_hs);
      end else if (w_tracking_q) begin
        if (w_hs && m_wlast) begin
          if (w_ahead_q == '0) begin
            w_done_q <= 1'b1;
          end else begin
            w_ahead_q <= w_ahead_q - 1'b1;
          end
        end
        if (aw_hs) begin
          if (aw_ahead_q == '0) begin
            aw_done_q <= 1'b1;
          end else begin
            aw_ahead_q <= aw_ahead_q - 1'b1;
          end
        end
        if (w_done_q && aw_done_q) begin
          w_tracking_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_start) begin
      w_port_q <= take_port;
      w_id_q   <= take_id;
      w_addr_q <= take_req.addr;
      w_len_q  <= take_req.len;
    end
  end

  // write beats of each port reach the bus in order
  logic [ WrPorts-1:0][SeqBits-1:0] bus_seq_q;
  logic [PortBits-1:0]              w_port;
  logic [ SeqBits-1:0]              w_seq;

  assign w_port = m_wdata[PortBits-1:0];
  assign w_seq  = m_wdata[PortBits+:SeqBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_seq_q <= '0;
    end else if (w_hs && int'(w_port) < WrPorts) begin
      bus_seq_q[w_port] <= bus_seq_q[w_port] + 1'b1;
    end
  end

  // returned error responses, by client
  logic    ret_r_err;
  logic    ret_b_err;
  client_t ret_r_client;
  client_t ret_b_client;

  always_comb begin
    ret_r_client = '0;
    ret_b_client = '0;
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_rsp_valid[p]) begin
        ret_r_client = rd_client_of(p);
      end
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_rsp_valid[p]) begin
        ret_b_client = wr_client_of(p);
      end
    end
  end

  assign ret_r_err = rd_fire && rd_rsp.resp[1];
  assign ret_b_err = wr_answer && wr_rsp.resp[1];

  // per slot: the first error response of the slot's clients on the bus since the slot's last
  // clear, and the error responses handed to the slot's clients since then
  logic [Slots-1:0] err_r_q;
  logic [Slots-1:0] err_b_q;
  logic [Slots-1:0] err_held_q;
  logic [Slots-1:0] err_match;
  logic [Slots-1:0] ret_match;
  logic [Slots-1:0] ret_write_seen_q;
  logic [Slots-1:0] r_err;
  logic [Slots-1:0] b_err;
  logic [Slots-1:0] clear_held;
  bus_err_t [Slots-1:0] bus_err_q;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic                                   err_seen_q;
    client_t                                err_r_client_q;
    logic    [                    1:0]      err_r_resp_q;
    client_t                                err_b_client_q;
    logic    [                    1:0]      err_b_resp_q;
    logic    [(1 << FvClientBits)-1:0][1:0] ret_seen_q;

    assign r_err[s] = r_hs && m_rresp_i[1] && in_slot(s, m_rid_i[FvIdBits-1-:FvClientBits]);
    assign b_err[s] = b_hs && m_bresp_i[1] && in_slot(s, m_bid_i[FvIdBits-1-:FvClientBits]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_seen_q <= 1'b0;
        err_r_q[s] <= 1'b0;
        err_b_q[s] <= 1'b0;
      end else if (err_clear[s] || !err_seen_q) begin
        err_seen_q <= r_err[s] || b_err[s];
        err_r_q[s] <= r_err[s];
        err_b_q[s] <= b_err[s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (err_clear[s] || !err_seen_q) begin
        err_r_client_q <= m_rid_i[FvIdBits-1-:FvClientBits];
        err_r_resp_q   <= m_rresp_i;
        err_b_client_q <= m_bid_i[FvIdBits-1-:FvClientBits];
        err_b_resp_q   <= m_bresp_i;
      end
      err_held_q[s] <= bus_err[s].valid && !err_clear[s];
      bus_err_q[s]  <= bus_err[s];
    end

    assign err_match[s] = (err_r_q[s] && client_t'(bus_err[s].client) == err_r_client_q
                           && bus_err[s].resp == err_r_resp_q)
                       || (err_b_q[s] && client_t'(bus_err[s].client) == err_b_client_q
                           && bus_err[s].resp == err_b_resp_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_seen_q <= '0;
        ret_write_seen_q[s] <= 1'b0;
      end else begin
        if (err_clear[s]) begin
          ret_seen_q <= '0;
          ret_write_seen_q[s] <= 1'b0;
        end
        if (ret_r_err && in_slot(s, ret_r_client)) begin
          ret_seen_q[ret_r_client][rd_rsp.resp[0]] <= 1'b1;
        end
        if (ret_b_err && in_slot(s, ret_b_client)) begin
          ret_seen_q[ret_b_client][wr_rsp.resp[0]] <= 1'b1;
          ret_write_seen_q[s] <= 1'b1;
        end
      end
    end

    assign ret_match[s] = ret_seen_q[client_t'(bus_err[s].client)][bus_err[s].resp[0]]
                       && bus_err[s].resp[1];
    assign clear_held[s] = err_clear[s] && dut.r_out_valid && dut.r_out.resp[1]
                        && dut.r_out.first_err
                        && in_slot(
        s, dut.r_out.id[FvIdBits-1-:FvClientBits]
    );

`ifdef FV_ERROR_BUS
    a_err_first :
    assert property (@(posedge clk_i) !rst_ni || !bus_err[s].valid || err_match[s]);
    a_err_slot :
    assert property (@(posedge clk_i) !rst_ni || !bus_err[s].valid || in_slot(
        s, client_t'(bus_err[s].client)
    ));

    c_err_first :
    cover property (@(posedge clk_i) rst_ni && bus_err[s].valid && err_r_q[s] && !err_held_q[s]);
    c_err_write :
    cover property (@(posedge clk_i) rst_ni && bus_err[s].valid && err_b_q[s] && !err_held_q[s]);
    c_err_clear_held :
    cover property (@(posedge clk_i) rst_ni && clear_held[s]);
`endif

`ifdef FV_ERROR
    a_err_hold :
    assert property (@(posedge clk_i) !rst_ni || !live_q || !err_held_q[s]
        || bus_err[s] == bus_err_q[s]);
    a_err_retired :
    assert property (@(posedge clk_i) !rst_ni || !bus_err[s].valid || ret_match[s]);

    c_err_retired :
    cover property (@(posedge clk_i) rst_ni && bus_err[s].valid && !err_held_q[s] && err_r_q[s]
        && !err_b_q[s] && ret_write_seen_q[s]);
    c_err_hold :
    cover property (@(posedge clk_i) rst_ni && err_held_q[s] && (r_err[s] || b_err[s]));
    c_err_other_clear :
    cover property (@(posedge clk_i) rst_ni && bus_err[s].valid && err_clear[1-s]);
`endif
  end

  // the sample slot's priority as the unit registers it, and the ingest port's own bursts
  logic                         smp_q;
  logic [$clog2(RdLimit+1)-1:0] ing_open_q;
  logic [$clog2(RdLimit+1)-1:0] ing_open_next;
  logic                         cap_armed_q;

  assign ing_open_next = ing_open_q + ($clog2(
      RdLimit + 1
  ))'(rd_taken[RdPortIngest]) - ($clog2(
      RdLimit + 1
  ))'(rd_done && rd_rsp_valid[RdPortIngest]);

  // armed once smp_active has stayed high with the ingest port at or below its cap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_q       <= 1'b0;
      ing_open_q  <= '0;
      cap_armed_q <= 1'b0;
    end else begin
      smp_q <= smp_active_i;
      ing_open_q <= ing_open_next;
      cap_armed_q <= smp_active_i && (cap_armed_q || ing_open_next <= ($clog2(
          RdLimit + 1
      ))'(IngestLimit));
    end
  end

  // cycles a read request has waited while the bus took addresses and at most half the
  // read bursts were outstanding
  logic [RdPorts-1:0][2:0] rd_wait_ready_q;
  logic                    bus_ready;

  assign bus_ready = m_arready_i && rd_open_q <= 3'(RdLimit / 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_ready_q <= '0;
    end else begin
      for (int unsigned p = 0; p < RdPorts; p++) begin
        if (!rd_head_valid[p] || rd_taken[p] || smp_q) begin
          rd_wait_ready_q[p] <= '0;
        end else if (bus_ready && rd_wait_ready_q[p] != '1) begin
          rd_wait_ready_q[p] <= rd_wait_ready_q[p] + 1'b1;
        end
      end
    end
  end

  // grants to other ports while a request waits, counted while the sample slot has no priority,
  // and grants to other sample ports while a sample port waits under the priority
  logic [RdPorts-1:0][2:0] rd_passed_q;
  logic [WrPorts-1:0][2:0] wr_passed_q;
  logic [RdPorts-1:0][2:0] rd_class_passed_q;
  logic [WrPorts-1:0][2:0] wr_class_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_passed_q <= '0;
      wr_passed_q <= '0;
      rd_class_passed_q <= '0;
      wr_class_passed_q <= '0;
    end else begin
      for (int unsigned p = 0; p < RdPorts; p++) begin
        if (!rd_head_valid[p] || rd_taken[p] || smp_q) begin
          rd_passed_q[p] <= '0;
        end else if (rd_take && rd_passed_q[p] != '1) begin
          rd_passed_q[p] <= rd_passed_q[p] + 1'b1;
        end
        if (!rd_head_valid[p] || rd_taken[p] || !smp_q || !RdSample[p]) begin
          rd_class_passed_q[p] <= '0;
        end else if (rd_take && rd_class_passed_q[p] != '1) begin
          rd_class_passed_q[p] <= rd_class_passed_q[p] + 1'b1;
        end
      end
      for (int unsigned p = 0; p < WrPorts; p++) begin
        if (!wr_head_valid[p] || wr_taken[p] || smp_q) begin
          wr_passed_q[p] <= '0;
        end else if (wr_take && wr_passed_q[p] != '1) begin
          wr_passed_q[p] <= wr_passed_q[p] + 1'b1;
        end
        if (!wr_head_valid[p] || wr_taken[p] || !smp_q || !WrSample[p]) begin
          wr_class_passed_q[p] <= '0;
        end else if (wr_take && wr_class_passed_q[p] != '1) begin
          wr_class_passed_q[p] <= wr_class_passed_q[p] + 1'b1;
        end
      end
    end
  end

  // each run proves one group of properties, with the other direction tied off where it plays no part
`ifdef FV_RD_ROUTE
  a_rd_route :
  assert property (@(posedge clk_i) !rst_ni || !r_tracked_fire || (rd_rsp_valid == rd_ports_of(
      r_id_q[FvIdBits-1-:FvClientBits]
  ) && rd_rsp.id == r_id_q[FvLidBits-1:0] && rd_rsp.data == r_data_q && rd_rsp.resp == r_resp_q &&
      rd_rsp.last == r_last_q));
  a_rd_tracked_inside :
  assert property (@(posedge clk_i) !rst_ni || !r_tracking_q || r_ahead_q < r_level_q);
  a_rd_onehot :
  assert property (@(posedge clk_i) !rst_ni || (rd_rsp_valid & (rd_rsp_valid - 1'b1)) == '0);
  c_rd_route :
  cover property (@(posedge clk_i) rst_ni && r_tracked_fire && r_level_q == 2'd2
      && rd_rsp_valid[RdPortCache]);
`endif

`ifdef FV_RD_COUNT
  a_rd_count :
  assert property (@(posedge clk_i) !rst_ni || 3'(dut.rd_count_q) == rd_open_q);
  a_rd_limit :
  assert property (@(posedge clk_i) !rst_ni || rd_open_q <= 3'(RdLimit));
  a_rd_pending :
  assert property (@(posedge clk_i) !rst_ni || rd_pending
      == (rd_open_q != '0 || rd_head_valid != '0 || dut.err_inflight));
  c_rd_full :
  cover property (@(posedge clk_i) rst_ni && rd_open_q == 3'(RdLimit) && rd_done);
`endif

`ifdef FV_RD_UNDERFLOW
  a_rd_no_underflow :
  assert property (@(posedge clk_i) !rst_ni || !rd_done || rd_open_q != '0 || rd_take);
`endif

`ifdef FV_RD_TRACKER
  a_r_tracked :
  assert property (@(posedge clk_i) !rst_ni || !dut.r_ret_valid_q || dut.rd_hit);
  c_r_tracked :
  cover property (@(posedge clk_i) rst_ni && dut.r_ret_valid_q && dut.r_ret_q.last
      && rd_open_q == 3'd3);
`endif

`ifdef FV_RD_FAIR
  c_rd_fair :
  cover property (@(posedge clk_i) rst_ni && rd_passed_q[RdPortDesc] == 3'(RdPorts - 1));
  c_rd_class_fair :
  cover property (@(posedge clk_i) rst_ni && rd_class_passed_q[RdPortCache] == 3'd1);
  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_fair
    a_rd_fair :
    assert property (@(posedge clk_i) !rst_ni || rd_passed_q[p] <= 3'(RdPorts - 1));
    a_rd_class_fair :
    assert property (@(posedge clk_i) !rst_ni || rd_class_passed_q[p] <= 3'd1);
  end
`endif

`ifdef FV_RD_PROGRESS
  c_rd_progress :
  cover property (@(posedge clk_i) rst_ni && rd_wait_ready_q[RdPortCache] == 3'(RdPorts - 1));
  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_progress
    a_rd_progress :
    assert property (@(posedge clk_i) !rst_ni || rd_wait_ready_q[p] <= 3'(RdPorts - 1));
  end
`endif

`ifdef FV_WR_ROUTE
  a_wr_onehot :
  assert property (@(posedge clk_i) !rst_ni || (wr_rsp_valid & (wr_rsp_valid - 1'b1)) == '0);
  a_b_route :
  assert property (@(posedge clk_i) !rst_ni || !live_q || wr_rsp_valid == (b_q ? wr_ports_of(
      bid_q[FvIdBits-1-:FvClientBits]
  ) : '0));
  a_b_fields :
  assert property (@(posedge clk_i) !rst_ni || !live_q || !b_q
      || (wr_rsp.id == bid_q[FvLidBits-1:0] && wr_rsp.resp == bresp_q));
  c_b_route :
  cover property (@(posedge clk_i) rst_ni && wr_rsp_valid[WrPortOut]
      && wr_port_open_q[WrPortOut] == 3'd2);
`endif

`ifdef FV_WR_COUNT
  a_wr_count :
  assert property (@(posedge clk_i) !rst_ni || 3'(dut.wr_count_q) == wr_open_q);
  a_wr_limit :
  assert property (@(posedge clk_i) !rst_ni || wr_open_q <= 3'(WrLimit));
  c_wr_full :
  cover property (@(posedge clk_i) rst_ni && wr_open_q == 3'(WrLimit) && wr_answer);
  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_count
    a_wr_port_count :
    assert property (@(posedge clk_i) !rst_ni || wr_port_count[p] == wr_port_open_q[p]);
    a_wr_pending :
    assert property (@(posedge clk_i) !rst_ni || wr_pending[p]
        == (wr_port_open_q[p] != '0 || wr_head_valid[p] || dut.err_inflight));
  end
`endif

`ifdef FV_WR_UNDERFLOW
  a_wr_no_underflow :
  assert property (@(posedge clk_i) !rst_ni || !wr_answer || wr_open_q != '0);
  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_underflow
    a_wr_port_no_underflow :
    assert property (@(posedge clk_i) !rst_ni || !wr_rsp_valid[p] || wr_port_open_q[p] != '0
        || wr_taken[p]);
    c_wr_port_answer :
    cover property (@(posedge clk_i) rst_ni && wr_rsp_valid[p] && wr_port_open_q[p] == 3'd1);
  end
`endif

`ifdef FV_WR_TRACKER
  a_b_tracked :
  assert property (@(posedge clk_i) !rst_ni || !dut.b_valid_q || dut.wr_hit);
  c_b_tracked :
  cover property (@(posedge clk_i) rst_ni && dut.b_valid_q && wr_open_q == 3'd3);
`endif

`ifdef FV_WR_ORDER
  a_aw_order :
  assert property (@(posedge clk_i) !rst_ni || !aw_current || !aw_hs
      || (m_awid == w_id_q && m_awaddr == w_addr_q && m_awlen == 8'(w_len_q)));
  a_w_port :
  assert property (@(posedge clk_i) !rst_ni || !w_current || !w_hs
      || (w_port == w_port_q && w_beat_q <= w_len_q && m_wlast == (w_beat_q == w_len_q)));
  a_w_tracked_inside :
  assert property (@(posedge clk_i) !rst_ni || !w_tracking_q || w_done_q
      || w_ahead_q < w_pending_q);
  c_aw_order :
  cover property (@(posedge clk_i) rst_ni && aw_current && aw_hs && w_done_q);
  c_w_port :
  cover property (@(posedge clk_i) rst_ni && w_current && w_hs && m_wlast && w_beat_q == 4'd2
      && w_port_q == 2'(WrPortOut));
`endif

`ifdef FV_WR_SEQ
  a_w_seq :
  assert property (@(posedge clk_i) !rst_ni || !w_hs
      || (int'(w_port) < WrPorts && w_seq == bus_seq_q[w_port]));
  c_w_seq :
  cover property (@(posedge clk_i) rst_ni && w_hs && w_seq == 3'd3 && w_port == 2'(WrPortCache));
`endif

`ifdef FV_WR_FAIR
  c_wr_fair :
  cover property (@(posedge clk_i) rst_ni && wr_passed_q[WrPortBuild] == 3'(WrPorts - 1));
  c_wr_class_fair :
  cover property (@(posedge clk_i) rst_ni && wr_class_passed_q[WrPortOut] == 3'd1);
  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_fair
    a_wr_fair :
    assert property (@(posedge clk_i) !rst_ni || wr_passed_q[p] <= 3'(WrPorts - 1));
    a_wr_class_fair :
    assert property (@(posedge clk_i) !rst_ni || wr_class_passed_q[p] <= 3'd1);
  end
`endif

`ifdef FV_RD_PRIO
  a_rd_prio :
  assert property (@(posedge clk_i) !rst_ni || !smp_q || (rd_head_valid & RdSample) == '0
      || (rd_taken & ~RdSample) == '0);
  c_rd_prio :
  cover property (@(posedge clk_i) rst_ni && smp_q && rd_head_valid[RdPortIngest]
      && rd_taken[RdPortReadback]);
`endif

`ifdef FV_WR_PRIO
  a_wr_prio :
  assert property (@(posedge clk_i) !rst_ni || !smp_q || (wr_head_valid & WrSample) == '0
      || (wr_taken & ~WrSample) == '0);
  c_wr_prio :
  cover property (@(posedge clk_i) rst_ni && smp_q && wr_head_valid[WrPortBuild]
      && wr_taken[WrPortOut]);
`endif

`ifdef FV_RD_CAP
  a_ingest_cap :
  assert property (@(posedge clk_i) !rst_ni || !cap_armed_q || ing_open_q <= ($clog2(
      RdLimit + 1
  ))'(IngestLimit));
  a_ingest_take :
  assert property (@(posedge clk_i) !rst_ni || !smp_q || !rd_taken[RdPortIngest]
      || ing_open_q < ($clog2(
      RdLimit + 1
  ))'(IngestLimit));
  c_ingest_cap :
  cover property (@(posedge clk_i) rst_ni && cap_armed_q && ing_open_q == ($clog2(
      RdLimit + 1
  ))'(IngestLimit) && rd_head_valid[RdPortIngest] && rd_take);
`endif

`ifdef FV_SLICE
  // every slice against a queue of what its client handed over and the unit has not taken
  typedef struct packed {
    logic [1:0] count;
    logic       room;
    logic       head_valid;
    logic       head_match;
  } slice_view_t;

  slice_view_t [RdPorts-1:0] rd_view;
  slice_view_t [WrPorts-1:0] wr_view;
  slice_view_t [WrPorts-1:0] wd_view;

  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_slice
    fv_rd_req_t       model_q [2];
    logic       [1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + 2'(rd_accepted[p]) - 2'(rd_taken[p]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_taken[p]) begin
        model_q[0] <= (rd_accepted[p] && count_q == 2'd1) ? rd_req_i[p] : model_q[1];
        model_q[1] <= rd_req_i[p];
      end else if (rd_accepted[p]) begin
        model_q[count_q[0]] <= rd_req_i[p];
      end
    end

    assign rd_view[p] = '{count_q, rd_req_ready[p], rd_head_valid[p], dut.rd_head[p] == model_q[0]};
  end

  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_slice
    fv_wr_req_t       model_q      [2];
    fv_wr_dat_t       data_model_q [2];
    logic       [1:0] count_q;
    logic       [1:0] data_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q      <= '0;
        data_count_q <= '0;
      end else begin
        count_q <= count_q + 2'(wr_accepted[p]) - 2'(wr_taken[p]);
        data_count_q <= data_count_q + 2'(wd_hs[p]) - 2'(dut.wd_head_ready[p] && dut.wd_head_valid[p]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_taken[p]) begin
        model_q[0] <= (wr_accepted[p] && count_q == 2'd1) ? wr_req_i[p] : model_q[1];
        model_q[1] <= wr_req_i[p];
      end else if (wr_accepted[p]) begin
        model_q[count_q[0]] <= wr_req_i[p];
      end
      if (dut.wd_head_ready[p] && dut.wd_head_valid[p]) begin
        data_model_q[0] <= (wd_hs[p] && data_count_q == 2'd1) ? wr_dat[p] : data_model_q[1];
        data_model_q[1] <= wr_dat[p];
      end else if (wd_hs[p]) begin
        data_model_q[data_count_q[0]] <= wr_dat[p];
      end
    end

    assign wr_view[p] = '{count_q, wr_req_ready[p], wr_head_valid[p], dut.wr_head[p] == model_q[0]};
    assign wd_view[p] = '{
            data_count_q,
            wr_dat_ready[p],
            dut.wd_head_valid[p],
            dut.wd_head[p] == data_model_q[0]
        };
  end

  slice_view_t [RdPorts+2*WrPorts-1:0] view;

  assign view = {wd_view, wr_view, rd_view};

  for (genvar i = 0; i < RdPorts + 2 * WrPorts; i++) begin : g_slice
    a_slice_depth :
    assert property (@(posedge clk_i) !rst_ni || view[i].count <= 2'd2);
    a_slice_valid :
    assert property (@(posedge clk_i) !rst_ni || view[i].head_valid == (view[i].count != '0));
    a_slice_order :
    assert property (@(posedge clk_i) !rst_ni || !view[i].head_valid || view[i].head_match);
    a_slice_ready :
    assert property (@(posedge clk_i) !rst_ni || !live_q || view[i].room == (view[i].count < 2'd2));

    c_slice_full :
    cover property (@(posedge clk_i) rst_ni && view[i].count == 2'd2 && view[i].head_match);
  end

  // a port streams one request per cycle through its slice
  logic rd_stream_q;

  always_ff @(posedge clk_i) begin
    rd_stream_q <= rd_accepted[RdPortCache] && rd_taken[RdPortCache];
  end

  c_rd_stream :
  cover property (@(posedge clk_i) rst_ni && live_q && rd_stream_q && rd_accepted[RdPortCache]
      && rd_taken[RdPortCache]);
`endif

endmodule
