module hfps_mport
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG           = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         rd_req_t      = hfps_pkg::rd_req_t,
    parameter  type         rd_rsp_t      = hfps_pkg::rd_rsp_t,
    parameter  type         wr_req_t      = hfps_pkg::wr_req_t,
    parameter  type         wr_dat_t      = hfps_pkg::wr_dat_t,
    parameter  type         wr_rsp_t      = hfps_pkg::wr_rsp_t,
    parameter  int unsigned INGEST_LIMIT  = 4,
    localparam int unsigned ByteCountBits = $clog2(CFG.data_bits / 8 + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // write address
    output logic                     m_awvalid_o,
    input  logic                     m_awready_i,
    output logic [  CFG.id_bits-1:0] m_awid_o,
    output logic [CFG.addr_bits-1:0] m_awaddr_o,
    output logic [              7:0] m_awlen_o,
    output logic [              2:0] m_awsize_o,
    output logic [              1:0] m_awburst_o,
    output logic [              3:0] m_awcache_o,
    output logic [              2:0] m_awprot_o,

    // write data
    output logic                       m_wvalid_o,
    input  logic                       m_wready_i,
    output logic [  CFG.data_bits-1:0] m_wdata_o,
    output logic [CFG.data_bits/8-1:0] m_wstrb_o,
    output logic                       m_wlast_o,

    // write response
    input  logic                   m_bvalid_i,
    output logic                   m_bready_o,
    input  logic [CFG.id_bits-1:0] m_bid_i,
    input  logic [            1:0] m_bresp_i,

    // read address
    output logic                     m_arvalid_o,
    input  logic                     m_arready_i,
    output logic [  CFG.id_bits-1:0] m_arid_o,
    output logic [CFG.addr_bits-1:0] m_araddr_o,
    output logic [              7:0] m_arlen_o,
    output logic [              2:0] m_arsize_o,
    output logic [              1:0] m_arburst_o,
    output logic [              3:0] m_arcache_o,
    output logic [              2:0] m_arprot_o,

    // read data
    input  logic                     m_rvalid_i,
    output logic                     m_rready_o,
    input  logic [  CFG.id_bits-1:0] m_rid_i,
    input  logic [CFG.data_bits-1:0] m_rdata_i,
    input  logic [              1:0] m_rresp_i,
    input  logic                     m_rlast_i,

    // read clients
    input  logic    [RdPorts-1:0] rd_req_valid_i,
    output logic    [RdPorts-1:0] rd_req_ready_o,
    input  rd_req_t [RdPorts-1:0] rd_req_i,
    output logic    [RdPorts-1:0] rd_rsp_valid_o,
    input  logic    [RdPorts-1:0] rd_rsp_ready_i,
    output rd_rsp_t               rd_rsp_o,

    // write clients
    input  logic    [WrPorts-1:0] wr_req_valid_i,
    output logic    [WrPorts-1:0] wr_req_ready_o,
    input  wr_req_t [WrPorts-1:0] wr_req_i,
    input  logic    [WrPorts-1:0] wr_dat_valid_i,
    output logic    [WrPorts-1:0] wr_dat_ready_o,
    input  wr_dat_t [WrPorts-1:0] wr_dat_i,
    output logic    [WrPorts-1:0] wr_rsp_valid_o,
    output wr_rsp_t               wr_rsp_o,

    // slots
    input logic smp_active_i,
    input logic bld_err_clear_i,
    input logic smp_err_clear_i,

    // error status
    output bus_err_t                     bld_bus_err_o,
    output bus_err_t                     smp_bus_err_o,
    output logic                         rd_pending_o,
    output logic     [      WrPorts-1:0] wr_pending_o,
    output logic                         rd_beat_bld_o,
    output logic                         rd_beat_smp_o,
    output logic     [ByteCountBits-1:0] wr_bytes_bld_o,
    output logic     [ByteCountBits-1:0] wr_bytes_smp_o,
    output logic                         idle_o,
    output logic                         bld_idle_o,
    output logic                         smp_idle_o,
    output logic                         busy_o
);

  localparam int unsigned AxiIdBits = CFG.id_bits;
  localparam int unsigned AxiAddrBits = CFG.addr_bits;
  localparam int unsigned AxiDataBits = CFG.data_bits;
  localparam int unsigned AxiStrbBits = CFG.data_bits / 8;
  localparam int unsigned LocalIdBits = CFG.lid_bits;
  localparam int unsigned ClientCodeBits = CFG.id_bits - CFG.lid_bits;
  localparam int unsigned ClientCodes = 1 << ClientCodeBits;
  localparam int unsigned BeatOffsetBits = $clog2(AxiStrbBits);
  localparam int unsigned PageOffsetBits = 12;
  localparam int unsigned PageBeatBits = PageOffsetBits - BeatOffsetBits;
  localparam int unsigned RdLimit = CFG.rd_outstanding;
  localparam int unsigned WrLimit = CFG.wr_outstanding;
  localparam int unsigned RdCountBits = $clog2(RdLimit + 1);
  localparam int unsigned WrCountBits = $clog2(WrLimit + 1);
  localparam int unsigned WrPortBits = $clog2(WrPorts);

  localparam logic [2:0] AxiSize = 3'(BeatOffsetBits);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b000;

  localparam logic [ClientCodes-1:0] BuildClients =
      (ClientCodes'(1) << ClientIngest) | (ClientCodes'(1) << ClientBuild);
  localparam logic [ClientCodes-1:0] SampleClients =
      (ClientCodes'(1) << ClientCacheFill) | (ClientCodes'(1) << ClientCacheWb)
      | (ClientCodes'(1) << ClientOut) | (ClientCodes'(1) << ClientReadback);

  typedef logic [AxiIdBits-1:0] axi_id_t;
  typedef logic [ClientCodeBits-1:0] client_code_t;

  typedef struct packed {
    axi_id_t                id;
    logic [AxiAddrBits-1:0] addr;
    logic [LenBits-1:0]     len;
  } burst_t;

  typedef struct packed {
    logic [RdPorts-1:0]     port;
    axi_id_t                id;
    logic [AxiDataBits-1:0] data;
    logic [1:0]             resp;
    logic                   last;
    logic                   first_err;
  } rbeat_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    logic       last;
    logic       first_err;
  } retire_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    logic       first_err;
  } bresp_t;

  // port and client codes
  function automatic client_code_t rd_client(int unsigned port);
    client_e client;
    case (port)
      RdPortDesc:     client = ClientDesc;
      RdPortIngest:   client = ClientIngest;
      RdPortReadback: client = ClientReadback;
      default:        client = ClientCacheFill;
    endcase
    return client_code_t'(client);
  endfunction

  function automatic client_code_t wr_client(int unsigned port);
    client_e client;
    case (port)
      WrPortBuild: client = ClientBuild;
      WrPortCache: client = ClientCacheWb;
      default:     client = ClientOut;
    endcase
    return client_code_t'(client);
  endfunction

  function automatic logic [RdPorts-1:0] rd_port_of(client_code_t client);
    logic [RdPorts-1:0] port;
    port = '0;
    for (int unsigned p = 0; p < RdPorts; p++) begin
      port[p] = (client == rd_client(p));
    end
    return port;
  endfunction

  function automatic logic [WrPorts-1:0] wr_port_of(client_code_t client);
    logic [WrPorts-1:0] port;
    port = '0;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      port[p] = (client == wr_client(p));
    end
    return port;
  endfunction

  // read path

  logic                      rd_room;
  logic    [    RdPorts-1:0] rd_grant;
  logic                      rd_take;
  burst_t                    ar_next;
  logic                      ar_stage_valid_q;
  burst_t                    ar_stage_q;
  logic                      ar_skid_ready;
  logic                      ar_push;
  logic                      ar_move;
  logic                      rd_track_ready;
  burst_t                    ar_out;
  logic    [RdCountBits-1:0] rd_count_q;
  logic    [    RdPorts-1:0] rd_arb_req;
  logic    [    RdPorts-1:0] rd_taken;
  logic    [    RdPorts-1:0] rd_done;
  logic    [    RdPorts-1:0] rd_head_valid;
  rd_req_t [    RdPorts-1:0] rd_head;

  // request slices
  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_slice
    hfps_mport_skid #(
        .T(rd_req_t)
    ) u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (rd_req_valid_i[p]),
        .in_ready_o (rd_req_ready_o[p]),
        .in_data_i  (rd_req_i[p]),
        .out_valid_o(rd_head_valid[p]),
        .out_ready_i(rd_taken[p]),
        .out_data_o (rd_head[p])
    );
  end

  // read arbitration
  hfps_mport_arb #(
      .N(RdPorts)
  ) u_rd_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_arb_req),
      .take_i (rd_take),
      .grant_o(rd_grant)
  );

  assign rd_room = (rd_count_q != RdCountBits'(RdLimit)) && (!ar_stage_valid_q || ar_move);

  always_comb begin
    ar_next = '0;
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_grant[p]) begin
        ar_next.id   = {rd_client(p), rd_head[p].id};
        ar_next.addr = rd_head[p].addr;
        ar_next.len  = rd_head[p].len;
      end
    end
  end

  assign rd_taken = rd_head_valid & rd_grant & {RdPorts{rd_room}};
  assign rd_take  = |rd_taken;

  // read request stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stage_valid_q <= 1'b0;
    end else if (rd_take) begin
      ar_stage_valid_q <= 1'b1;
    end else if (ar_move) begin
      ar_stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      ar_stage_q <= ar_next;
    end
  end

  assign ar_move = ar_skid_ready && rd_track_ready;
  assign ar_push = ar_stage_valid_q && ar_move;

  hfps_mport_skid #(
      .T(burst_t)
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_skid_ready),
      .in_data_i  (ar_stage_q),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o (ar_out)
  );

  assign m_arid_o = ar_out.id;
  assign m_araddr_o = ar_out.addr;
  assign m_arlen_o = 8'(ar_out.len);
  assign m_arsize_o = AxiSize;
  assign m_arburst_o = AxiBurstIncr;
  assign m_arcache_o = AxiCacheModifiable;
  assign m_arprot_o = AxiProtData;

  // read data
  rbeat_t  r_in;
  rbeat_t  r_out;
  logic    r_out_valid;
  logic    r_fire;
  logic    r_done;
  logic    r_ret_valid_q;
  retire_t r_ret_q;
  logic    rd_hit;
  logic    rd_track_empty;
  logic [AxiAddrBits-1:0] rd_err_addr;
  logic    r_bus_first;

  always_comb begin
    r_in.port = rd_port_of(m_rid_i[AxiIdBits-1-:ClientCodeBits]);
    r_in.id = m_rid_i;
    r_in.data = m_rdata_i;
    r_in.resp = m_rresp_i;
    r_in.last = m_rlast_i;
    r_in.first_err = r_bus_first;
  end

  // bready stays low until the first cycle after reset, as rready does in its skid buffer
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // rready comes from the skid register, never from a client's ready
  hfps_mport_skid #(
      .T(rbeat_t)
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_rvalid_i),
      .in_ready_o (m_rready_o),
      .in_data_i  (r_in),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_fire),
      .out_data_o (r_out)
  );

  // a beat with no read client is dropped so that the bus keeps moving
  assign rd_rsp_valid_o = r_out.port & {RdPorts{r_out_valid}};
  assign r_fire = r_out_valid && ((|(r_out.port & rd_rsp_ready_i)) || (r_out.port == '0));
  assign r_done = r_fire && r_out.last;
  assign rd_done = r_out.port & {RdPorts{r_done}};

  always_comb begin
    rd_rsp_o = '0;
    rd_rsp_o.data = r_out.data;
    rd_rsp_o.id = r_out.id[LocalIdBits-1:0];
    rd_rsp_o.resp = r_out.resp;
    rd_rsp_o.last = r_out.last;
  end

  logic err_inflight;
  logic bld_err_inflight;
  logic smp_err_inflight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
    end else if (rd_take && !r_done) begin
      rd_count_q <= rd_count_q + 1'b1;
    end else if (r_done && !rd_take) begin
      rd_count_q <= rd_count_q - 1'b1;
    end
  end

  // read retire
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ret_valid_q <= 1'b0;
    end else begin
      r_ret_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r_ret_q.id        <= r_out.id;
      r_ret_q.resp      <= r_out.resp;
      r_ret_q.last      <= r_out.last;
      r_ret_q.first_err <= r_out.first_err;
    end
  end

  hfps_mport_track #(
      .ENTRIES  (RdLimit),
      .ID_BITS  (AxiIdBits),
      .ADDR_BITS(AxiAddrBits)
  ) u_rd_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ins_valid_i(ar_push),
      .ins_id_i   (ar_stage_q.id),
      .ins_addr_i (ar_stage_q.addr),
      .ins_ready_o(rd_track_ready),
      .ret_valid_i(r_ret_valid_q),
      .ret_id_i   (r_ret_q.id),
      .ret_last_i (r_ret_q.last),
      .ret_hit_o  (rd_hit),
      .ret_addr_o (rd_err_addr),
      .empty_o    (rd_track_empty)
  );

  // a request in its slice counts as pending, because its client has already let it go
  assign rd_pending_o = (rd_count_q != '0) || (rd_head_valid != '0) || err_inflight;

  // write path

  logic                                         wr_room;
  logic    [    WrPorts-1:0]                    wr_grant;
  logic                                         wr_take;
  burst_t                                       aw_next;
  logic    [ WrPortBits-1:0]                    wr_grant_index;
  logic                                         aw_stage_valid_q;
  burst_t                                       aw_stage_q;
  logic                                         aw_skid_ready;
  logic                                         aw_push;
  logic                                         aw_move;
  logic                                         wr_track_ready;
  burst_t                                       aw_out;
  logic    [WrCountBits-1:0]                    wr_count_q;
  logic    [WrCountBits-1:0]                    wr_port_count_q  [WrPorts];
  logic                                         order_in_ready;
  logic                                         data_busy;
  logic    [    WrPorts-1:0]                    wr_arb_req;
  logic    [    WrPorts-1:0]                    wr_open;
  logic    [    WrPorts-1:0][ByteCountBits-1:0] wr_port_bytes;
  logic    [    WrPorts-1:0]                    wr_taken;
  logic    [    WrPorts-1:0]                    wr_head_valid;
  wr_req_t [    WrPorts-1:0]                    wr_head;
  logic    [    WrPorts-1:0]                    wd_head_valid;
  logic    [    WrPorts-1:0]                    wd_head_ready;
  wr_dat_t [    WrPorts-1:0]                    wd_head;

  // request and data slices
  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_slice
    hfps_mport_skid #(
        .T(wr_req_t)
    ) u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_req_valid_i[p]),
        .in_ready_o (wr_req_ready_o[p]),
        .in_data_i  (wr_req_i[p]),
        .out_valid_o(wr_head_valid[p]),
        .out_ready_i(wr_taken[p]),
        .out_data_o (wr_head[p])
    );

    hfps_mport_skid #(
        .T(wr_dat_t)
    ) u_data_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_dat_valid_i[p]),
        .in_ready_o (wr_dat_ready_o[p]),
        .in_data_i  (wr_dat_i[p]),
        .out_valid_o(wd_head_valid[p]),
        .out_ready_i(wd_head_ready[p]),
        .out_data_o (wd_head[p])
    );
  end

  // write arbitration
  hfps_mport_arb #(
      .N(WrPorts)
  ) u_wr_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wr_arb_req),
      .take_i (wr_take),
      .grant_o(wr_grant)
  );

  assign wr_room = (wr_count_q != WrCountBits'(WrLimit))
                && (!aw_stage_valid_q || aw_move)
                && order_in_ready;
  assign wr_taken = wr_head_valid & wr_grant & {WrPorts{wr_room}};
  assign wr_take = |wr_taken;

  always_comb begin
    aw_next = '0;
    wr_grant_index = '0;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_grant[p]) begin
        aw_next.id = {wr_client(p), wr_head[p].id};
        aw_next.addr = wr_head[p].addr;
        aw_next.len = wr_head[p].len;
        wr_grant_index = WrPortBits'(p);
      end
    end
  end

  // write request stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stage_valid_q <= 1'b0;
    end else if (wr_take) begin
      aw_stage_valid_q <= 1'b1;
    end else if (aw_move) begin
      aw_stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      aw_stage_q <= aw_next;
    end
  end

  assign aw_move = aw_skid_ready && wr_track_ready;
  assign aw_push = aw_stage_valid_q && aw_move;

  hfps_mport_skid #(
      .T(burst_t)
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_skid_ready),
      .in_data_i  (aw_stage_q),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o (aw_out)
  );

  assign m_awid_o = aw_out.id;
  assign m_awaddr_o = aw_out.addr;
  assign m_awlen_o = 8'(aw_out.len);
  assign m_awsize_o = AxiSize;
  assign m_awburst_o = AxiBurstIncr;
  assign m_awcache_o = AxiCacheModifiable;
  assign m_awprot_o = AxiProtData;

  // write data order
  hfps_mport_data #(
      .CFG     (CFG),
      .wr_dat_t(wr_dat_t)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (wr_take),
      .take_port_i   (wr_grant_index),
      .take_len_i    (aw_next.len),
      .take_ready_o  (order_in_ready),
      .wr_dat_valid_i(wd_head_valid),
      .wr_dat_ready_o(wd_head_ready),
      .wr_dat_i      (wd_head),
      .m_wvalid_o    (m_wvalid_o),
      .m_wready_i    (m_wready_i),
      .m_wdata_o     (m_wdata_o),
      .m_wstrb_o     (m_wstrb_o),
      .m_wlast_o     (m_wlast_o),
      .wr_bytes_o    (wr_port_bytes),
      .busy_o        (data_busy)
  );

  // write response
  logic                     b_valid_q;
  bresp_t                   b_q;
  logic     [WrPorts-1:0]   rsp_valid_q;
  wr_rsp_t                  rsp_q;
  logic                     b_bus_first;
  logic                     wr_hit;
  logic                     wr_track_empty;
  logic   [AxiAddrBits-1:0] wr_err_addr;

  assign m_bready_o = running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_bvalid_i && running_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_bvalid_i) begin
      b_q.id        <= m_bid_i;
      b_q.resp      <= m_bresp_i;
      b_q.first_err <= b_bus_first;
    end
  end

  // The clients take the response from their own registers, decoded by port as it is taken
  // from the bus. b_q.id also feeds the write tracker's compares, and its load sat on the path
  // from a client's response match into the sequencer's status.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= wr_port_of(m_bid_i[AxiIdBits-1-:ClientCodeBits])
                   & {WrPorts{m_bvalid_i && running_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_bvalid_i) begin
      rsp_q      <= '0;
      rsp_q.id   <= m_bid_i[LocalIdBits-1:0];
      rsp_q.resp <= m_bresp_i;
    end
  end

  assign wr_rsp_valid_o = rsp_valid_q;
  assign wr_rsp_o = rsp_q;

  hfps_mport_track #(
      .ENTRIES  (WrLimit),
      .ID_BITS  (AxiIdBits),
      .ADDR_BITS(AxiAddrBits)
  ) u_wr_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ins_valid_i(aw_push),
      .ins_id_i   (aw_stage_q.id),
      .ins_addr_i (aw_stage_q.addr),
      .ins_ready_o(wr_track_ready),
      .ret_valid_i(b_valid_q),
      .ret_id_i   (b_q.id),
      .ret_last_i (1'b1),
      .ret_hit_o  (wr_hit),
      .ret_addr_o (wr_err_addr),
      .empty_o    (wr_track_empty)
  );

  // outstanding writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
    end else if (wr_take && !b_valid_q) begin
      wr_count_q <= wr_count_q + 1'b1;
    end else if (b_valid_q && !wr_take) begin
      wr_count_q <= wr_count_q - 1'b1;
    end
  end

  for (genvar p = 0; p < WrPorts; p++) begin : g_wr_port
    logic taken;
    logic answered;

    assign taken = wr_taken[p];
    assign answered = wr_rsp_valid_o[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_port_count_q[p] <= '0;
      end else if (taken && !answered) begin
        wr_port_count_q[p] <= wr_port_count_q[p] + 1'b1;
      end else if (answered && !taken) begin
        wr_port_count_q[p] <= wr_port_count_q[p] - 1'b1;
      end
    end

    assign wr_open[p] = (wr_port_count_q[p] != '0);
    assign wr_pending_o[p] = wr_open[p] || wr_head_valid[p] || err_inflight;
  end

  // error capture, one per slot
  logic r_bld_first;
  logic r_smp_first;
  logic b_bld_first;
  logic b_smp_first;
  logic bld_err_busy;
  logic smp_err_busy;

  // a beat or response belongs to one slot, so one flag carries the first error of either
  assign r_bus_first = r_bld_first || r_smp_first;
  assign b_bus_first = b_bld_first || b_smp_first;

  hfps_mport_error #(
      .CFG    (CFG),
      .CLIENTS(BuildClients)
  ) u_bld_error (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (bld_err_clear_i),
      .r_bus_valid_i (m_rvalid_i && m_rready_o),
      .r_bus_fail_i  (m_rresp_i[1]),
      .r_bus_client_i(m_rid_i[AxiIdBits-1-:ClientCodeBits]),
      .b_bus_valid_i (m_bvalid_i && m_bready_o),
      .b_bus_fail_i  (m_bresp_i[1]),
      .b_bus_client_i(m_bid_i[AxiIdBits-1-:ClientCodeBits]),
      .r_out_fire_i  (r_fire),
      .r_out_fail_i  (r_out.resp[1]),
      .r_out_client_i(r_out.id[AxiIdBits-1-:ClientCodeBits]),
      .r_ret_valid_i (r_ret_valid_q),
      .r_ret_client_i(r_ret_q.id[AxiIdBits-1-:ClientCodeBits]),
      .r_ret_resp_i  (r_ret_q.resp),
      .r_ret_first_i (r_ret_q.first_err),
      .b_valid_i     (b_valid_q),
      .b_client_i    (b_q.id[AxiIdBits-1-:ClientCodeBits]),
      .b_resp_i      (b_q.resp),
      .b_first_i     (b_q.first_err),
      .rd_err_addr_i (rd_err_addr),
      .wr_err_addr_i (wr_err_addr),
      .r_bus_first_o (r_bld_first),
      .b_bus_first_o (b_bld_first),
      .inflight_o    (bld_err_inflight),
      .busy_o        (bld_err_busy),
      .bus_err_o     (bld_bus_err_o)
  );

  hfps_mport_error #(
      .CFG    (CFG),
      .CLIENTS(SampleClients)
  ) u_smp_error (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (smp_err_clear_i),
      .r_bus_valid_i (m_rvalid_i && m_rready_o),
      .r_bus_fail_i  (m_rresp_i[1]),
      .r_bus_client_i(m_rid_i[AxiIdBits-1-:ClientCodeBits]),
      .b_bus_valid_i (m_bvalid_i && m_bready_o),
      .b_bus_fail_i  (m_bresp_i[1]),
      .b_bus_client_i(m_bid_i[AxiIdBits-1-:ClientCodeBits]),
      .r_out_fire_i  (r_fire),
      .r_out_fail_i  (r_out.resp[1]),
      .r_out_client_i(r_out.id[AxiIdBits-1-:ClientCodeBits]),
      .r_ret_valid_i (r_ret_valid_q),
      .r_ret_client_i(r_ret_q.id[AxiIdBits-1-:ClientCodeBits]),
      .r_ret_resp_i  (r_ret_q.resp),
      .r_ret_first_i (r_ret_q.first_err),
      .b_valid_i     (b_valid_q),
      .b_client_i    (b_q.id[AxiIdBits-1-:ClientCodeBits]),
      .b_resp_i      (b_q.resp),
      .b_first_i     (b_q.first_err),
      .rd_err_addr_i (rd_err_addr),
      .wr_err_addr_i (wr_err_addr),
      .r_bus_first_o (r_smp_first),
      .b_bus_first_o (b_smp_first),
      .inflight_o    (smp_err_inflight),
      .busy_o        (smp_err_busy),
      .bus_err_o     (smp_bus_err_o)
  );

  assign err_inflight = bld_err_inflight || smp_err_inflight;

  // slot priority, ingest cap, per-slot idle and counts
  logic slot_busy;

  hfps_mport_slot #(
      .CFG         (CFG),
      .INGEST_LIMIT(INGEST_LIMIT)
  ) u_slot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .smp_active_i      (smp_active_i),
      .rd_req_valid_i    (rd_head_valid),
      .wr_req_valid_i    (wr_head_valid),
      .rd_arb_req_o      (rd_arb_req),
      .wr_arb_req_o      (wr_arb_req),
      .rd_taken_i        (rd_taken),
      .rd_done_i         (rd_done),
      .wr_taken_i        (wr_taken),
      .wr_open_i         (wr_open),
      .bld_err_inflight_i(bld_err_inflight),
      .smp_err_inflight_i(smp_err_inflight),
      .bld_idle_o        (bld_idle_o),
      .smp_idle_o        (smp_idle_o),
      .r_bus_valid_i     (m_rvalid_i && m_rready_o),
      .r_bus_client_i    (m_rid_i[AxiIdBits-1-:ClientCodeBits]),
      .wr_bytes_i        (wr_port_bytes),
      .rd_beat_bld_o     (rd_beat_bld_o),
      .rd_beat_smp_o     (rd_beat_smp_o),
      .wr_bytes_bld_o    (wr_bytes_bld_o),
      .wr_bytes_smp_o    (wr_bytes_smp_o),
      .busy_o            (slot_busy)
  );

  // idle for fatal drain
  assign idle_o = (rd_count_q == '0)
               && (wr_count_q == '0)
               && (rd_head_valid == '0)
               && (wr_head_valid == '0)
               && !err_inflight;

  // busy flag
  // stay busy for the first edge after reset, which raises every slice and skid ready. Otherwise
  // the first request after reset would wait a cycle longer than any later one.
  assign busy_o = !running_q
               || (rd_count_q != '0)
               || (wr_count_q != '0)
               || (rd_head_valid != '0)
               || (wr_head_valid != '0)
               || (wd_head_valid != '0)
               || ar_stage_valid_q
               || aw_stage_valid_q
               || m_arvalid_o
               || m_awvalid_o
               || m_wvalid_o
               || r_out_valid
               || r_ret_valid_q
               || b_valid_q
               || bld_err_busy
               || smp_err_busy
               || slot_busy
               || data_busy
               || !rd_track_empty
               || !wr_track_empty;

`ifndef SYNTHESIS
  // verilog_format: off
  // the checks read the reset as sampled at the clock. At the top level it is released by a
  // register on the same edge, and simulators differ on when a plain disable is evaluated.
  /* verilator lint_off SYNCASYNCNET */

  // axi handshakes
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      {m_arid_o, m_araddr_o, m_arlen_o}
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(
      {m_awid_o, m_awaddr_o, m_awlen_o}
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(
      {m_wdata_o, m_wstrb_o, m_wlast_o}
  ));
  a_axi_inputs_known :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) !$isunknown(
      {m_awready_i, m_wready_i, m_bvalid_i, m_arready_i, m_rvalid_i}
  ));

  // bursts within 4 KiB
  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    m_arvalid_o |-> (m_araddr_o[BeatOffsetBits-1:0] == '0)
      && (int'(m_araddr_o[PageOffsetBits-1:BeatOffsetBits]) + int'(m_arlen_o) < (1 << PageBeatBits)));
  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    m_awvalid_o |-> (m_awaddr_o[BeatOffsetBits-1:0] == '0)
      && (int'(m_awaddr_o[PageOffsetBits-1:BeatOffsetBits]) + int'(m_awlen_o) < (1 << PageBeatBits)));

  // outstanding limits
  a_rd_limit :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    rd_count_q <= RdCountBits'(RdLimit));
  a_wr_limit :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    wr_count_q <= WrCountBits'(WrLimit));
  a_rd_underflow :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    r_done |-> (rd_count_q != '0) || rd_take);
  a_wr_underflow :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    b_valid_q |-> (wr_count_q != '0));

  // responses match bursts
  a_rid_client :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) m_rvalid_i |-> (rd_port_of(
      m_rid_i[AxiIdBits-1-:ClientCodeBits]
  ) != '0));
  a_bid_client :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) m_bvalid_i |-> (wr_port_of(
      m_bid_i[AxiIdBits-1-:ClientCodeBits]
  ) != '0));
  a_r_tracked :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) r_ret_valid_q |-> rd_hit);
  a_b_tracked :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) b_valid_q |-> wr_hit);
  // readies settled before the clock may stop
  a_idle_readies :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    !busy_o |-> (&rd_req_ready_o) && (&wr_req_ready_o) && (&wr_dat_ready_o) && m_rready_o
      && m_bready_o && ar_skid_ready && aw_skid_ready);

  a_rd_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) $onehot0(rd_rsp_valid_o));
  a_wr_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) $onehot0(wr_rsp_valid_o));

  a_client_inputs_known :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) !$isunknown(
      {rd_req_valid_i, rd_rsp_ready_i, wr_req_valid_i, wr_dat_valid_i, bld_err_clear_i,
       smp_err_clear_i, smp_active_i}
  ));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
