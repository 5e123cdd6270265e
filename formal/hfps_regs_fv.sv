module hfps_regs_fv
  import hfps_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host
    input logic        s_awvalid_i,
    input logic [11:0] s_awaddr_i,
    input logic        s_wvalid_i,
    input logic [31:0] s_wdata_i,
    input logic [ 3:0] s_wstrb_i,
    input logic        s_bready_i,
    input logic        s_arvalid_i,
    input logic [11:0] s_araddr_i,
    input logic        s_rready_i,
    input logic        qreqn_i,

    // memory port
    input logic           rd_req_ready_i,
    input logic           rd_rsp_valid_i,
    input logic [1:0]     rd_rsp_resp_i,
    input logic [255:0]   rd_rsp_data_i,

    // sequencer
    input logic           job_ready_i,
    input logic           handoff_i,
    input logic           cpl_done_i,
    input logic           cpl_err_i,
    input logic           rd_pending_i,
    input logic           wr_pending_i,
    input logic           dbg_build_valid_i,
    input logic           dbg_max_valid_i
);

  localparam int unsigned IndexBits = 16;
  localparam int unsigned SizeBits = 17;
  localparam int unsigned EvalBits = $clog2(CFG.lanes) + 1;
  localparam logic [CFG.lid_bits-1:0] FetchId = '0;

  logic        s_awready;
  logic        s_wready;
  logic        s_bvalid;
  logic [ 1:0] s_bresp;
  logic        s_arready;
  logic        s_rvalid;
  logic [31:0] s_rdata;
  logic [ 1:0] s_rresp;
  logic        irq;
  logic        rd_req_valid;
  rd_req_t     rd_req;
  logic        rd_rsp_ready;
  rd_rsp_t     rd_rsp;
  logic        job_valid;
  job_t        job;
  logic        abort;
  logic        checkpoint_valid;
  logic [CountBits-1:0] checkpoint;
  logic        resume;
  logic [CFG.addr_bits-1:0] cpl_addr;
  cpl_t        cpl;
  logic        dbg_req_valid;
  dbg_req_t    dbg_req;
  logic        fetch_block;
  logic        qstopped;
  logic        regs_busy;
  logic        desc_pending;
  logic        axil_pending;
  logic        qacceptn;
  logic        qdeny;
  logic        qactive;
  logic [Units-1:0] unit_en;
  perf_t       perf;

  assign cpl = '0;
  assign axil_pending = s_awvalid_i || s_wvalid_i || s_arvalid_i;

  // sequencer slots: a job taken fills the build slot, moves to a free sample slot while the
  // queue runs, and leaves it with its record
  logic        bld_q;
  logic        smp_q;
  logic        halted_out;
  seq_status_t status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_q <= 1'b0;
      smp_q <= 1'b0;
    end else begin
      if (job_valid && job_ready_i) begin
        bld_q <= 1'b1;
      end else if (handoff_i && bld_q && !smp_q && !halted_out) begin
        bld_q <= 1'b0;
        smp_q <= 1'b1;
      end
      if (cpl_done_i) begin
        smp_q <= 1'b0;
      end
    end
  end

  always_comb begin
    status = '0;
    status.active = bld_q || smp_q;
    status.bld_busy = bld_q;
    status.smp_busy = smp_q;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hfps_regs #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (rst_ni),
      .s_awvalid_i       (s_awvalid_i),
      .s_awready_o       (s_awready),
      .s_awaddr_i        (s_awaddr_i),
      .s_wvalid_i        (s_wvalid_i),
      .s_wready_o        (s_wready),
      .s_wdata_i         (s_wdata_i),
      .s_wstrb_i         (s_wstrb_i),
      .s_bvalid_o        (s_bvalid),
      .s_bready_i        (s_bready_i),
      .s_bresp_o         (s_bresp),
      .s_arvalid_i       (s_arvalid_i),
      .s_arready_o       (s_arready),
      .s_araddr_i        (s_araddr_i),
      .s_rvalid_o        (s_rvalid),
      .s_rready_i        (s_rready_i),
      .s_rdata_o         (s_rdata),
      .s_rresp_o         (s_rresp),
      .irq_o             (irq),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req),
      .rd_rsp_valid_i    (rd_rsp_valid_i),
      .rd_rsp_ready_o    (rd_rsp_ready),
      .rd_rsp_i          (rd_rsp),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready_i),
      .job_o             (job),
      .status_i          (status),
      .iteration_i       ('0),
      .abort_o           (abort),
      .checkpoint_valid_o(checkpoint_valid),
      .checkpoint_o      (checkpoint),
      .resume_o          (resume),
      .halted_o          (halted_out),
      .cpl_addr_o        (cpl_addr),
      .cpl_done_i        (cpl_done_i),
      .cpl_err_i         (cpl_err_i),
      .cpl_resp_i        (cpl_err_i ? RespSlvErr : RespOkay),
      .cpl_i             (cpl),
      .cpl_buserr_i      ('0),
      .dbg_req_valid_o   (dbg_req_valid),
      .dbg_req_o         (dbg_req),
      .dbg_build_valid_i (dbg_build_valid_i),
      .dbg_build_data_i  ('0),
      .dbg_max_valid_i   (dbg_max_valid_i),
      .dbg_max_data_i    ('0),
      .perf_i            ('0),
      .fetch_block_i     (fetch_block),
      .qstopped_i        (qstopped),
      .regs_busy_o       (regs_busy),
      .desc_pending_o    (desc_pending)
  );

  hfps_pwr #(
      .CFG(CFG)
  ) u_pwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .qreqn_i       (qreqn_i),
      .qacceptn_o    (qacceptn),
      .qdeny_o       (qdeny),
      .qactive_o     (qactive),
      .axil_pending_i(axil_pending),
      .regs_busy_i   (regs_busy),
      .desc_pending_i(desc_pending),
      .jobs_held_i   (bld_q || smp_q),
      .wr_pending_i  (wr_pending_i),
      .rd_pending_i  (rd_pending_i),
      .fetch_block_o (fetch_block),
      .qstopped_o    (qstopped),
      .unit_busy_i   ('0),
      .unit_wake_i   ('0),
      .unit_en_o     (unit_en),
      .bld_start_i   (1'b0),
      .bld_phase_i   (PhaseIdle),
      .handoff_i     (1'b0),
      .smp_phase_i   (PhaseIdle),
      .cpl_done_i    (1'b0),
      .rd_beat_bld_i (1'b0),
      .rd_beat_smp_i (1'b0),
      .wr_bytes_bld_i('0),
      .wr_bytes_smp_i('0),
      .dist_evals_i  (EvalBits'(0)),
      .cache_hit_i   (1'b0),
      .cache_miss_i  (1'b0),
      .iteration_i   (1'b0),
      .perf_o        (perf)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one reset, at the start
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started != !rst_ni);

  // memory port slave, one burst at a time, answering with the burst's id
  logic                    slave_busy_q;
  logic [CFG.lid_bits-1:0] slave_id_q;
  logic [LenBits-1:0]      slave_left_q;
  logic                    rd_req_hs;

  assign rd_req_hs = rd_req_valid && rd_req_ready_i;

  always_comb begin
    rd_rsp = '0;
    rd_rsp.data = rd_rsp_data_i;
    rd_rsp.id = slave_id_q;
    rd_rsp.resp = rd_rsp_resp_i;
    rd_rsp.last = slave_left_q == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slave_busy_q <= 1'b0;
      slave_id_q   <= '0;
      slave_left_q <= '0;
    end else if (rd_req_hs) begin
      slave_busy_q <= 1'b1;
      slave_id_q   <= rd_req.id;
      slave_left_q <= rd_req.len;
    end else if (rd_rsp_valid_i) begin
      slave_busy_q <= slave_left_q != '0;
      slave_left_q <= slave_left_q - 1'b1;
    end
  end

  m_one_burst :
  assume property (@(posedge clk_i) !slave_busy_q || !rd_req_ready_i);
  m_rsp_open :
  assume property (@(posedge clk_i) !rd_rsp_valid_i || slave_busy_q);

  // host holds an access until it is taken
  logic        aw_wait_q;
  logic        w_wait_q;
  logic        ar_wait_q;
  logic [11:0] awaddr_q;
  logic [35:0] wbeat_q;
  logic [11:0] araddr_q;

  always_ff @(posedge clk_i) begin
    aw_wait_q <= s_awvalid_i && !s_awready;
    w_wait_q  <= s_wvalid_i && !s_wready;
    ar_wait_q <= s_arvalid_i && !s_arready;
    awaddr_q  <= s_awaddr_i;
    wbeat_q   <= {s_wdata_i, s_wstrb_i};
    araddr_q  <= s_araddr_i;
  end

  m_aw_hold :
  assume property (@(posedge clk_i) !started || !aw_wait_q
      || (s_awvalid_i && s_awaddr_i == awaddr_q));
  m_w_hold :
  assume property (@(posedge clk_i) !started || !w_wait_q
      || (s_wvalid_i && {s_wdata_i, s_wstrb_i} == wbeat_q));
  m_ar_hold :
  assume property (@(posedge clk_i) !started || !ar_wait_q
      || (s_arvalid_i && s_araddr_i == araddr_q));

  // the build slot takes a job only while empty, and a record ends the sample slot's job
  m_ready_empty :
  assume property (@(posedge clk_i) !job_ready_i || !bld_q);
  m_cpl_for_job :
  assume property (@(posedge clk_i) !cpl_done_i || smp_q);

  // q-channel controller
  logic past_qreqn_q;
  logic past_qacceptn_q;
  logic past_qdeny_q;

  always_ff @(posedge clk_i) begin
    past_qreqn_q    <= qreqn_i;
    past_qacceptn_q <= qacceptn;
    past_qdeny_q    <= qdeny;
  end

  m_req_reset :
  assume property (@(posedge clk_i) started || qreqn_i);
  m_req_fall :
  assume property (@(posedge clk_i) !started || !past_qreqn_q || qreqn_i
      || (past_qacceptn_q && !past_qdeny_q));
  m_req_rise :
  assume property (@(posedge clk_i) !started || past_qreqn_q || !qreqn_i
      || !past_qacceptn_q || past_qdeny_q);

  // ring state, recomputed here
  logic [IndexBits-1:0] dring_cons;
  logic [SizeBits-1:0]  dring_size;
  logic [IndexBits-1:0] cring_prod;
  logic [IndexBits-1:0] cring_cons;
  logic [SizeBits-1:0]  cring_size;
  logic                 halted;
  logic                 cring_full;
  logic                 cring_room;

  function automatic logic [IndexBits-1:0] advance(logic [IndexBits-1:0] index,
                                                   logic [SizeBits-1:0] size);
    if (SizeBits'(index) + 1'b1 == size) begin
      return '0;
    end
    return index + 1'b1;
  endfunction

  assign dring_cons = dut.dring_cons_q;
  assign dring_size = dut.dring_size_q;
  assign cring_prod = dut.cring_prod_q;
  assign cring_cons = dut.cring_cons_q;
  assign cring_size = dut.cring_size_q;
  assign halted = dut.cpl_error_q;
  assign cring_full = advance(cring_prod, cring_size) == cring_cons;
  assign cring_room = !cring_full && (!smp_q
                   || advance(advance(cring_prod, cring_size), cring_size) != cring_cons);

  // descriptor fetches, counted at the read port
  logic fetch_req;
  logic fetch_last;
  logic fetch_open_q;

  assign fetch_req = rd_req_valid && rd_req.id == FetchId;
  assign fetch_last = rd_rsp_valid_i && slave_id_q == FetchId && slave_left_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_open_q <= 1'b0;
    end else if (fetch_req && rd_req_ready_i) begin
      fetch_open_q <= 1'b1;
    end else if (fetch_last) begin
      fetch_open_q <= 1'b0;
    end
  end

  // previous cycle
  logic                 live_q;
  logic                 fetch_last_q;
  logic                 cpl_okay_q;
  logic                 fetch_req_q;
  logic                 may_fetch_q;
  logic                 halted_q;
  logic [IndexBits-1:0] dring_cons_q;
  logic [SizeBits-1:0]  dring_size_q;
  logic [IndexBits-1:0] cring_prod_q;
  logic [SizeBits-1:0]  cring_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_last_q <= fetch_last;
    cpl_okay_q   <= cpl_done_i && !cpl_err_i;
    fetch_req_q  <= fetch_req || fetch_open_q;
    may_fetch_q  <= !halted && cring_room && !fetch_block && !bld_q;
    halted_q     <= halted;
    dring_cons_q <= dring_cons;
    dring_size_q <= dring_size;
    cring_prod_q <= cring_prod;
    cring_size_q <= cring_size;
  end

  a_cons_step :
  assert property (@(posedge clk_i) !live_q
      || dring_cons == (fetch_last_q ? advance(dring_cons_q, dring_size_q) : dring_cons_q));
  a_prod_okay :
  assert property (@(posedge clk_i) !live_q
      || cring_prod == (cpl_okay_q ? advance(cring_prod_q, cring_size_q) : cring_prod_q));
  a_fetch_start :
  assert property (@(posedge clk_i) !live_q || !fetch_req || fetch_req_q || may_fetch_q);
  // a fetch already under way when a record write fails is completed
  a_no_fetch_halted :
  assert property (@(posedge clk_i) !live_q || !fetch_req || fetch_req_q || !halted_q);
  a_build_slot_busy :
  assert property (@(posedge clk_i) !rst_ni || !bld_q
      || (!fetch_req && !fetch_open_q && !job_valid));
  a_halted_out :
  assert property (@(posedge clk_i) !rst_ni || halted_out == halted);
  a_stopped_quiet :
  assert property (@(posedge clk_i) !rst_ni || qacceptn
      || (!rd_req_valid && !job_valid && !desc_pending && !s_awready && !s_wready && !s_arready));

  c_fetch :
  cover property (@(posedge clk_i) live_q && fetch_last_q && dring_cons == '0);
  c_prod_okay :
  cover property (@(posedge clk_i) live_q && cpl_okay_q && cring_prod == '0);
  c_prod_error :
  cover property (@(posedge clk_i) live_q && halted && dut.dring_prod_q != dring_cons);
  c_full_waits :
  cover property (@(posedge clk_i) live_q && cring_full && dut.dring_prod_q != dring_cons
      && !bld_q && !halted);
  c_fetch_start :
  cover property (@(posedge clk_i) live_q && fetch_req && !fetch_req_q);
  c_stopped :
  cover property (@(posedge clk_i) live_q && !qacceptn && axil_pending);
  c_job_doorbell :
  cover property (@(posedge clk_i) live_q && bld_q && dut.dring_prod_q != dring_cons
      && !cring_full && !halted);
  c_fetch_behind :
  cover property (@(posedge clk_i) live_q && fetch_req && !fetch_req_q && smp_q);
  c_second_slot_waits :
  cover property (@(posedge clk_i) live_q && smp_q && !bld_q && !cring_room && !cring_full
      && dut.dring_prod_q != dring_cons && !halted);
  c_denied_fetch :
  cover property (@(posedge clk_i) live_q && qdeny && fetch_open_q);

endmodule
