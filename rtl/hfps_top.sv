module hfps_top
  import hfps_pkg::*;
#(
    parameter cfg_t CFG = hfps_pkg::CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // register slave
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    // protection attributes ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    // protection attributes ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // memory master
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [    CFG.id_bits-1:0] m_axi_awid,
    output logic [  CFG.addr_bits-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic [                3:0] m_axi_awcache,
    output logic [                2:0] m_axi_awprot,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    output logic [  CFG.data_bits-1:0] m_axi_wdata,
    output logic [CFG.data_bits/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    input  logic [    CFG.id_bits-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    output logic [    CFG.id_bits-1:0] m_axi_arid,
    output logic [  CFG.addr_bits-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic [                3:0] m_axi_arcache,
    output logic [                2:0] m_axi_arprot,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    input  logic [    CFG.id_bits-1:0] m_axi_rid,
    input  logic [  CFG.data_bits-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,

    output logic irq_o,

    // quiescence interface
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o
);

  // reset and clocks
  logic rst_n;
  logic rst_live;
  logic [Units-1:0] unit_en;
  logic [Units-1:0] unit_busy;
  logic [Units-1:0] unit_wake;
  logic [Units-1:0] unit_clk;

  hfps_clocks u_clocks (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .test_en_i (test_en_i),
      .unit_en_i (unit_en),
      .rst_no    (rst_n),
      .live_o    (rst_live),
      .unit_clk_o(unit_clk)
  );

  // memory port clients
  logic        [    RdPorts-1:0] rd_req_valid;
  logic        [    RdPorts-1:0] rd_req_ready;
  rd_req_t     [    RdPorts-1:0] rd_req;
  logic        [    RdPorts-1:0] rd_rsp_valid;
  logic        [    RdPorts-1:0] rd_rsp_ready;
  rd_rsp_t                       rd_rsp;
  logic        [    WrPorts-1:0] wr_req_valid;
  logic        [    WrPorts-1:0] wr_req_ready;
  wr_req_t     [    WrPorts-1:0] wr_req;
  logic        [    WrPorts-1:0] wr_dat_valid;
  logic        [    WrPorts-1:0] wr_dat_ready;
  wr_dat_t     [    WrPorts-1:0] wr_dat;
  logic        [    WrPorts-1:0] wr_rsp_valid;
  wr_rsp_t                       wr_rsp;
  logic        [    WrPorts-1:0] wr_pending;
  logic                          rd_pending;
  logic                          mem_idle;
  logic                          bld_idle;
  logic                          smp_idle;
  logic                          rd_beat_bld;
  logic                          rd_beat_smp;
  logic        [            5:0] wr_bytes_bld;
  logic        [            5:0] wr_bytes_smp;
  bus_err_t                      bld_bus_err;
  bus_err_t                      smp_bus_err;

  // sequencer control
  logic                          job_valid;
  logic                          job_ready;
  job_t                          job;
  seq_status_t                   seq_status;
  logic                          jobs_held;
  logic                          halted;
  logic        [  CountBits-1:0] iteration;
  logic                          iteration_done;
  logic                          abort;
  logic                          checkpoint_valid;
  logic        [  CountBits-1:0] checkpoint;
  logic                          resume;
  logic                          bld_start_event;
  logic                          handoff;
  phase_e                        bld_phase;
  phase_e                        smp_phase;

  // slot controls
  logic                          bld_clear;
  logic                          bld_discard;
  logic                          bld_err_clear;
  bank_t                         bld_bank;
  logic                          smp_clear;
  logic                          smp_discard;
  logic                          smp_err_clear;
  bank_t                         smp_bank;
  split_t                        smp_split;

  // ingest and build
  logic                          ing_cmd_valid;
  logic                          ing_cmd_ready;
  ingest_cmd_t                   ing_cmd;
  logic                          ing_done;
  logic        [  CountBits-1:0] ing_admitted;
  logic        [  CountBits-1:0] ing_crop;
  logic        [  CountBits-1:0] ing_nan;
  logic                          ing_bld_busy;
  logic                          ing_rbk_busy;
  logic                          rbk_cmd_valid;
  logic                          rbk_cmd_ready;
  ingest_cmd_t                   rbk_cmd;
  logic                          pt_valid;
  logic                          pt_ready;
  point_t                        pt;
  logic                          ctr_valid;
  logic                          ctr_ready;
  point_t                        ctr;
  logic                          bld_cmd_valid;
  logic                          bld_cmd_ready;
  build_cmd_t                    bld_cmd;
  logic                          bld_done;
  logic                          bld_fault;
  status_e                       bld_status;
  logic                          bld_start_found;
  point_t                        bld_start;
  logic                          bld_clear_busy;

  // build tables for cubes
  logic                          occ_re;
  logic        [OccWordBits-1:0] occ_addr;
  logic        [ BlockCubes-1:0] occ_rdata;
  logic                          ptr_re;
  cube_t                         ptr_addr;
  cube_ptr_t                     ptr_rdata;
  logic                          ptab_re;
  cube_ptr_t                     ptab_addr;
  ptab_entry_t                   ptab_rdata;
  logic                          next_re;
  page_t                         next_addr;
  page_t                         next_rdata;
  logic                          box_re;
  page_t                         box_addr;
  box_t                          box_rdata;

  // queries and pages
  logic                          qry_valid;
  logic                          qry_ready;
  query_t                        qry;
  logic                          qdone_valid;
  qdone_t                        qdone;
  logic                          preq_valid;
  logic                          preq_ready;
  page_req_t                     preq;
  logic                          dlv_valid;
  logic                          dlv_ready;
  page_dlv_t                     dlv;
  logic                          pret_valid;
  logic                          pret_ready;
  page_ret_t                     pret;
  logic                          retire_valid;
  tag_t                          retire_tag;
  logic                          cache_cmd_valid;
  cache_cmd_t                    cache_cmd;
  logic                          cache_flush;
  logic                          cache_drop;
  logic                          cache_idle;
  logic                          cache_clear_busy;
  logic                          cache_hit;
  logic                          cache_miss;
  logic        [     LaneBits:0] dist_evals;

  // hierarchy interface
  logic                          upd_valid;
  logic                          upd_ready;
  blkmax_t                       upd;
  logic                          walk_valid;
  logic                          walk_ready;
  logic                          sample_valid;
  logic                          sample_ready;
  sample_t                       sample;
  logic                          max_clear_busy;

  // selector interface
  logic                          cand_valid;
  logic                          cand_ready;
  cand_t                         cand;
  thresh_t                       thresh;
  logic                          fin_valid;
  logic                          fin_ready;
  tag_t                          fin_tag;
  logic                          row_valid;
  logic                          row_ready;
  row_entry_t                    row;
  logic                          topk_clear_busy;

  // output interface
  logic                          out_cmd_valid;
  logic                          out_cmd_ready;
  out_cmd_t                      out_cmd;
  logic                          smp_valid;
  logic                          smp_ready;
  out_sample_t                   smp;
  logic                          cpl_valid;
  logic                          cpl_ready;
  cpl_t                          cpl;
  logic        [   AddrBits-1:0] cpl_addr;
  logic                          cpl_done;
  logic                          cpl_err;
  logic        [            1:0] cpl_resp;
  bus_err_t                      cpl_buserr;

  // debug window
  logic                          dbg_req_valid;
  dbg_req_t                      dbg_req;
  logic                          dbg_build_valid;
  dbg_data_t                     dbg_build_data;
  logic                          dbg_max_valid;
  dbg_data_t                     dbg_max_data;

  // power control
  perf_t                         perf;
  logic                          regs_busy;
  logic                          desc_pending;
  logic                          fetch_block;
  logic                          qstopped;
  logic                          axil_pending;

  assign axil_pending = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;

  // unit clock enables
  assign unit_wake[UnitMport] = |rd_req_valid || |wr_req_valid || |wr_dat_valid
                              || m_axi_rvalid || m_axi_bvalid || bld_err_clear || smp_err_clear;
  assign unit_wake[UnitIngest] = ing_cmd_valid || rbk_cmd_valid || rd_rsp_valid[RdPortIngest]
                               || rd_rsp_valid[RdPortReadback] || bld_discard || smp_discard;
  // the builder registers the sample bank select, so the handoff that changes it wakes the unit
  assign unit_wake[UnitBuild] = bld_cmd_valid || pt_valid || wr_rsp_valid[WrPortBuild]
                              || bld_clear || bld_discard || dbg_req_valid || occ_re || ptr_re
                              || ptab_re || next_re || box_re || handoff;
  assign unit_wake[UnitCube] = qry_valid || retire_valid || smp_clear || smp_discard;
  assign unit_wake[UnitCache] = preq_valid || pret_valid || rd_rsp_valid[RdPortCache]
                              || wr_rsp_valid[WrPortCache] || cache_cmd_valid || cache_flush
                              || cache_drop || smp_clear || smp_discard;
  assign unit_wake[UnitDist] = dlv_valid || qry_valid || smp_clear || smp_discard;
  assign unit_wake[UnitMax] = upd_valid || walk_valid || smp_clear || smp_discard || dbg_req_valid;
  assign unit_wake[UnitTopk] = cand_valid || fin_valid || qry_valid || smp_clear || smp_discard;
  assign unit_wake[UnitSeq] = job_valid || abort || resume || cpl_done;
  assign unit_wake[UnitOut] = out_cmd_valid || smp_valid || row_valid || cpl_valid
                            || wr_rsp_valid[WrPortOut] || smp_discard;

  assign jobs_held = seq_status.bld_busy || seq_status.smp_busy;

  hfps_regs #(
      .CFG      (CFG),
      .job_t    (job_t),
      .rd_req_t (rd_req_t),
      .rd_rsp_t (rd_rsp_t),
      .dbg_req_t(dbg_req_t)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .live_i            (rst_live),
      .s_awvalid_i       (s_axil_awvalid),
      .s_awready_o       (s_axil_awready),
      .s_awaddr_i        (s_axil_awaddr),
      .s_wvalid_i        (s_axil_wvalid),
      .s_wready_o        (s_axil_wready),
      .s_wdata_i         (s_axil_wdata),
      .s_wstrb_i         (s_axil_wstrb),
      .s_bvalid_o        (s_axil_bvalid),
      .s_bready_i        (s_axil_bready),
      .s_bresp_o         (s_axil_bresp),
      .s_arvalid_i       (s_axil_arvalid),
      .s_arready_o       (s_axil_arready),
      .s_araddr_i        (s_axil_araddr),
      .s_rvalid_o        (s_axil_rvalid),
      .s_rready_i        (s_axil_rready),
      .s_rdata_o         (s_axil_rdata),
      .s_rresp_o         (s_axil_rresp),
      .irq_o             (irq_o),
      .rd_req_valid_o    (rd_req_valid[RdPortDesc]),
      .rd_req_ready_i    (rd_req_ready[RdPortDesc]),
      .rd_req_o          (rd_req[RdPortDesc]),
      .rd_rsp_valid_i    (rd_rsp_valid[RdPortDesc]),
      .rd_rsp_ready_o    (rd_rsp_ready[RdPortDesc]),
      .rd_rsp_i          (rd_rsp),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready),
      .job_o             (job),
      .status_i          (seq_status),
      .iteration_i       (iteration),
      .abort_o           (abort),
      .checkpoint_valid_o(checkpoint_valid),
      .checkpoint_o      (checkpoint),
      .resume_o          (resume),
      .halted_o          (halted),
      .cpl_addr_o        (cpl_addr),
      .cpl_done_i        (cpl_done),
      .cpl_err_i         (cpl_err),
      .cpl_resp_i        (cpl_resp),
      .cpl_i             (cpl),
      .cpl_buserr_i      (cpl_buserr),
      .dbg_req_valid_o   (dbg_req_valid),
      .dbg_req_o         (dbg_req),
      .dbg_build_valid_i (dbg_build_valid),
      .dbg_build_data_i  (dbg_build_data),
      .dbg_max_valid_i   (dbg_max_valid),
      .dbg_max_data_i    (dbg_max_data),
      .perf_i            (perf),
      .fetch_block_i     (fetch_block),
      .qstopped_i        (qstopped),
      .regs_busy_o       (regs_busy),
      .desc_pending_o    (desc_pending)
  );

  hfps_pwr #(
      .CFG(CFG)
  ) u_pwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .qreqn_i       (qreqn_i),
      .qacceptn_o    (qacceptn_o),
      .qdeny_o       (qdeny_o),
      .qactive_o     (qactive_o),
      .axil_pending_i(axil_pending),
      .regs_busy_i   (regs_busy),
      .desc_pending_i(desc_pending),
      .jobs_held_i   (jobs_held),
      .wr_pending_i  (|wr_pending),
      .rd_pending_i  (rd_pending),
      .fetch_block_o (fetch_block),
      .qstopped_o    (qstopped),
      .unit_busy_i   (unit_busy),
      .unit_wake_i   (unit_wake),
      .unit_en_o     (unit_en),
      .bld_start_i   (bld_start_event),
      .bld_phase_i   (bld_phase),
      .handoff_i     (handoff),
      .smp_phase_i   (smp_phase),
      .cpl_done_i    (cpl_done),
      .rd_beat_bld_i (rd_beat_bld),
      .rd_beat_smp_i (rd_beat_smp),
      .wr_bytes_bld_i(wr_bytes_bld),
      .wr_bytes_smp_i(wr_bytes_smp),
      .dist_evals_i  (dist_evals),
      .cache_hit_i   (cache_hit),
      .cache_miss_i  (cache_miss),
      .iteration_i   (iteration_done),
      .perf_o        (perf)
  );

  hfps_mport #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_dat_t(wr_dat_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_mport (
      .clk_i          (unit_clk[UnitMport]),
      .rst_ni         (rst_n),
      .m_awvalid_o    (m_axi_awvalid),
      .m_awready_i    (m_axi_awready),
      .m_awid_o       (m_axi_awid),
      .m_awaddr_o     (m_axi_awaddr),
      .m_awlen_o      (m_axi_awlen),
      .m_awsize_o     (m_axi_awsize),
      .m_awburst_o    (m_axi_awburst),
      .m_awcache_o    (m_axi_awcache),
      .m_awprot_o     (m_axi_awprot),
      .m_wvalid_o     (m_axi_wvalid),
      .m_wready_i     (m_axi_wready),
      .m_wdata_o      (m_axi_wdata),
      .m_wstrb_o      (m_axi_wstrb),
      .m_wlast_o      (m_axi_wlast),
      .m_bvalid_i     (m_axi_bvalid),
      .m_bready_o     (m_axi_bready),
      .m_bid_i        (m_axi_bid),
      .m_bresp_i      (m_axi_bresp),
      .m_arvalid_o    (m_axi_arvalid),
      .m_arready_i    (m_axi_arready),
      .m_arid_o       (m_axi_arid),
      .m_araddr_o     (m_axi_araddr),
      .m_arlen_o      (m_axi_arlen),
      .m_arsize_o     (m_axi_arsize),
      .m_arburst_o    (m_axi_arburst),
      .m_arcache_o    (m_axi_arcache),
      .m_arprot_o     (m_axi_arprot),
      .m_rvalid_i     (m_axi_rvalid),
      .m_rready_o     (m_axi_rready),
      .m_rid_i        (m_axi_rid),
      .m_rdata_i      (m_axi_rdata),
      .m_rresp_i      (m_axi_rresp),
      .m_rlast_i      (m_axi_rlast),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_ready_i (rd_rsp_ready),
      .rd_rsp_o       (rd_rsp),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_dat_valid_i (wr_dat_valid),
      .wr_dat_ready_o (wr_dat_ready),
      .wr_dat_i       (wr_dat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .smp_active_i   (seq_status.smp_busy),
      .bld_err_clear_i(bld_err_clear),
      .smp_err_clear_i(smp_err_clear),
      .bld_bus_err_o  (bld_bus_err),
      .smp_bus_err_o  (smp_bus_err),
      .rd_pending_o   (rd_pending),
      .wr_pending_o   (wr_pending),
      .rd_beat_bld_o  (rd_beat_bld),
      .rd_beat_smp_o  (rd_beat_smp),
      .wr_bytes_bld_o (wr_bytes_bld),
      .wr_bytes_smp_o (wr_bytes_smp),
      .idle_o         (mem_idle),
      .bld_idle_o     (bld_idle),
      .smp_idle_o     (smp_idle),
      .busy_o         (unit_busy[UnitMport])
  );

  hfps_ingest #(
      .CFG     (CFG),
      .cmd_t   (ingest_cmd_t),
      .point_t (point_t),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_ingest (
      .clk_i             (unit_clk[UnitIngest]),
      .rst_ni            (rst_n),
      .bld_discard_i     (bld_discard),
      .rbk_discard_i     (smp_discard),
      .cmd_valid_i       (ing_cmd_valid),
      .cmd_ready_o       (ing_cmd_ready),
      .cmd_i             (ing_cmd),
      .rd_req_valid_o    (rd_req_valid[RdPortIngest]),
      .rd_req_ready_i    (rd_req_ready[RdPortIngest]),
      .rd_req_o          (rd_req[RdPortIngest]),
      .rd_rsp_valid_i    (rd_rsp_valid[RdPortIngest]),
      .rd_rsp_ready_o    (rd_rsp_ready[RdPortIngest]),
      .pt_valid_o        (pt_valid),
      .pt_ready_i        (pt_ready),
      .pt_o              (pt),
      .done_o            (ing_done),
      .admitted_o        (ing_admitted),
      .crop_o            (ing_crop),
      .nan_o             (ing_nan),
      .rbk_cmd_valid_i   (rbk_cmd_valid),
      .rbk_cmd_ready_o   (rbk_cmd_ready),
      .rbk_cmd_i         (rbk_cmd),
      .rbk_rd_req_valid_o(rd_req_valid[RdPortReadback]),
      .rbk_rd_req_ready_i(rd_req_ready[RdPortReadback]),
      .rbk_rd_req_o      (rd_req[RdPortReadback]),
      .rbk_rd_rsp_valid_i(rd_rsp_valid[RdPortReadback]),
      .rbk_rd_rsp_ready_o(rd_rsp_ready[RdPortReadback]),
      .ctr_valid_o       (ctr_valid),
      .ctr_ready_i       (ctr_ready),
      .ctr_o             (ctr),
      .rd_rsp_i          (rd_rsp),
      .bld_busy_o        (ing_bld_busy),
      .rbk_busy_o        (ing_rbk_busy),
      .busy_o            (unit_busy[UnitIngest])
  );

  hfps_build #(
      .CFG         (CFG),
      .cmd_t       (build_cmd_t),
      .point_t     (point_t),
      .ptab_entry_t(ptab_entry_t),
      .wr_req_t    (wr_req_t),
      .wr_dat_t    (wr_dat_t),
      .wr_rsp_t    (wr_rsp_t),
      .dbg_req_t   (dbg_req_t)
  ) u_build (
      .clk_i          (unit_clk[UnitBuild]),
      .rst_ni         (rst_n),
      .clear_i        (bld_clear),
      .discard_i      (bld_discard),
      .clear_busy_o   (bld_clear_busy),
      .bld_bank_i     (bld_bank),
      .smp_bank_i     (smp_bank),
      .cmd_valid_i    (bld_cmd_valid),
      .cmd_ready_o    (bld_cmd_ready),
      .cmd_i          (bld_cmd),
      .pt_valid_i     (pt_valid),
      .pt_ready_o     (pt_ready),
      .pt_i           (pt),
      .in_done_i      (ing_done),
      .done_o         (bld_done),
      .fault_o        (bld_fault),
      .status_o       (bld_status),
      .start_found_o  (bld_start_found),
      .start_o        (bld_start),
      .wr_req_valid_o (wr_req_valid[WrPortBuild]),
      .wr_req_ready_i (wr_req_ready[WrPortBuild]),
      .wr_req_o       (wr_req[WrPortBuild]),
      .wr_dat_valid_o (wr_dat_valid[WrPortBuild]),
      .wr_dat_ready_i (wr_dat_ready[WrPortBuild]),
      .wr_dat_o       (wr_dat[WrPortBuild]),
      .wr_rsp_valid_i (wr_rsp_valid[WrPortBuild]),
      .wr_rsp_i       (wr_rsp),
      .occ_re_i       (occ_re),
      .occ_addr_i     (occ_addr),
      .occ_rdata_o    (occ_rdata),
      .ptr_re_i       (ptr_re),
      .ptr_addr_i     (ptr_addr),
      .ptr_rdata_o    (ptr_rdata),
      .ptab_re_i      (ptab_re),
      .ptab_addr_i    (ptab_addr),
      .ptab_rdata_o   (ptab_rdata),
      .next_re_i      (next_re),
      .next_addr_i    (next_addr),
      .next_rdata_o   (next_rdata),
      .box_re_i       (box_re),
      .box_addr_i     (box_addr),
      .box_rdata_o    (box_rdata),
      .dbg_req_valid_i(dbg_req_valid),
      .dbg_req_i      (dbg_req),
      .dbg_rsp_valid_o(dbg_build_valid),
      .dbg_rsp_o      (dbg_build_data),
      .busy_o         (unit_busy[UnitBuild])
  );

  hfps_cube #(
      .CFG         (CFG),
      .query_t     (query_t),
      .page_req_t  (page_req_t),
      .qdone_t     (qdone_t),
      .ptab_entry_t(ptab_entry_t),
      .thresh_t    (thresh_t)
  ) u_cube (
      .clk_i         (unit_clk[UnitCube]),
      .rst_ni        (rst_n),
      .clear_i       (smp_clear),
      .discard_i     (smp_discard),
      .split_i       (smp_split),
      .qry_valid_i   (qry_valid),
      .qry_ready_o   (qry_ready),
      .qry_i         (qry),
      .occ_re_o      (occ_re),
      .occ_addr_o    (occ_addr),
      .occ_rdata_i   (occ_rdata),
      .ptr_re_o      (ptr_re),
      .ptr_addr_o    (ptr_addr),
      .ptr_rdata_i   (ptr_rdata),
      .ptab_re_o     (ptab_re),
      .ptab_addr_o   (ptab_addr),
      .ptab_rdata_i  (ptab_rdata),
      .next_re_o     (next_re),
      .next_addr_o   (next_addr),
      .next_rdata_i  (next_rdata),
      .box_re_o      (box_re),
      .box_addr_o    (box_addr),
      .box_rdata_i   (box_rdata),
      .req_valid_o   (preq_valid),
      .req_ready_i   (preq_ready),
      .req_o         (preq),
      .qdone_valid_o (qdone_valid),
      .qdone_o       (qdone),
      .retire_valid_i(retire_valid),
      .retire_tag_i  (retire_tag),
      .thresh_i      (thresh),
      .busy_o        (unit_busy[UnitCube])
  );

  hfps_pcache #(
      .CFG       (CFG),
      .cmd_t     (cache_cmd_t),
      .page_req_t(page_req_t),
      .page_dlv_t(page_dlv_t),
      .page_ret_t(page_ret_t),
      .rd_req_t  (rd_req_t),
      .rd_rsp_t  (rd_rsp_t),
      .wr_req_t  (wr_req_t),
      .wr_dat_t  (wr_dat_t),
      .wr_rsp_t  (wr_rsp_t)
  ) u_pcache (
      .clk_i         (unit_clk[UnitCache]),
      .rst_ni        (rst_n),
      .clear_i       (smp_clear),
      .discard_i     (smp_discard),
      .clear_busy_o  (cache_clear_busy),
      .cmd_valid_i   (cache_cmd_valid),
      .cmd_i         (cache_cmd),
      .flush_i       (cache_flush),
      .drop_i        (cache_drop),
      .idle_o        (cache_idle),
      .req_valid_i   (preq_valid),
      .req_ready_o   (preq_ready),
      .req_i         (preq),
      .dlv_valid_o   (dlv_valid),
      .dlv_ready_i   (dlv_ready),
      .dlv_o         (dlv),
      .ret_valid_i   (pret_valid),
      .ret_ready_o   (pret_ready),
      .ret_i         (pret),
      .rd_req_valid_o(rd_req_valid[RdPortCache]),
      .rd_req_ready_i(rd_req_ready[RdPortCache]),
      .rd_req_o      (rd_req[RdPortCache]),
      .rd_rsp_valid_i(rd_rsp_valid[RdPortCache]),
      .rd_rsp_ready_o(rd_rsp_ready[RdPortCache]),
      .rd_rsp_i      (rd_rsp),
      .wr_req_valid_o(wr_req_valid[WrPortCache]),
      .wr_req_ready_i(wr_req_ready[WrPortCache]),
      .wr_req_o      (wr_req[WrPortCache]),
      .wr_dat_valid_o(wr_dat_valid[WrPortCache]),
      .wr_dat_ready_i(wr_dat_ready[WrPortCache]),
      .wr_dat_o      (wr_dat[WrPortCache]),
      .wr_rsp_valid_i(wr_rsp_valid[WrPortCache]),
      .wr_rsp_i      (wr_rsp),
      .hit_o         (cache_hit),
      .miss_o        (cache_miss),
      .busy_o        (unit_busy[UnitCache])
  );

  hfps_dist #(
      .CFG       (CFG),
      .query_t   (query_t),
      .page_dlv_t(page_dlv_t),
      .page_ret_t(page_ret_t),
      .blkmax_t  (blkmax_t),
      .cand_t    (cand_t),
      .thresh_t  (thresh_t)
  ) u_dist (
      .clk_i         (unit_clk[UnitDist]),
      .rst_ni        (rst_n),
      .clear_i       (smp_clear),
      .discard_i     (smp_discard),
      .qry_valid_i   (qry_valid && qry_ready),
      .qry_i         (qry),
      .dlv_valid_i   (dlv_valid),
      .dlv_ready_o   (dlv_ready),
      .dlv_i         (dlv),
      .ret_valid_o   (pret_valid),
      .ret_ready_i   (pret_ready),
      .ret_o         (pret),
      .upd_valid_o   (upd_valid),
      .upd_ready_i   (upd_ready),
      .upd_o         (upd),
      .retire_valid_o(retire_valid),
      .retire_tag_o  (retire_tag),
      .cand_valid_o  (cand_valid),
      .cand_ready_i  (cand_ready),
      .cand_o        (cand),
      .thresh_i      (thresh),
      .evals_o       (dist_evals),
      .busy_o        (unit_busy[UnitDist])
  );

  hfps_max #(
      .CFG      (CFG),
      .blkmax_t (blkmax_t),
      .sample_t (sample_t),
      .dbg_req_t(dbg_req_t)
  ) u_max (
      .clk_i          (unit_clk[UnitMax]),
      .rst_ni         (rst_n),
      .clear_i        (smp_clear),
      .discard_i      (smp_discard),
      .clear_busy_o   (max_clear_busy),
      .upd_valid_i    (upd_valid),
      .upd_ready_o    (upd_ready),
      .upd_i          (upd),
      .walk_valid_i   (walk_valid),
      .walk_ready_o   (walk_ready),
      .sample_valid_o (sample_valid),
      .sample_ready_i (sample_ready),
      .sample_o       (sample),
      .dbg_req_valid_i(dbg_req_valid),
      .dbg_req_i      (dbg_req),
      .dbg_rsp_valid_o(dbg_max_valid),
      .dbg_rsp_o      (dbg_max_data),
      .busy_o         (unit_busy[UnitMax])
  );

  hfps_topk #(
      .CFG        (CFG),
      .query_t    (query_t),
      .cand_t     (cand_t),
      .thresh_t   (thresh_t),
      .row_entry_t(row_entry_t)
  ) u_topk (
      .clk_i       (unit_clk[UnitTopk]),
      .rst_ni      (rst_n),
      .clear_i     (smp_clear),
      .discard_i   (smp_discard),
      .clear_busy_o(topk_clear_busy),
      .qry_valid_i (qry_valid && qry_ready),
      .qry_i       (qry),
      .cand_valid_i(cand_valid),
      .cand_ready_o(cand_ready),
      .cand_i      (cand),
      .fin_valid_i (fin_valid),
      .fin_ready_o (fin_ready),
      .fin_tag_i   (fin_tag),
      .thresh_o    (thresh),
      .row_valid_o (row_valid),
      .row_ready_i (row_ready),
      .row_o       (row),
      .busy_o      (unit_busy[UnitTopk])
  );

  hfps_seq #(
      .CFG         (CFG),
      .job_t       (job_t),
      .job_ctx_t   (job_ctx_t),
      .seq_status_t(seq_status_t),
      .ingest_cmd_t(ingest_cmd_t),
      .build_cmd_t (build_cmd_t),
      .cache_cmd_t (cache_cmd_t),
      .out_cmd_t   (out_cmd_t),
      .query_t     (query_t),
      .qdone_t     (qdone_t),
      .sample_t    (sample_t),
      .out_sample_t(out_sample_t),
      .cpl_t       (cpl_t)
  ) u_seq (
      .clk_i             (unit_clk[UnitSeq]),
      .rst_ni            (rst_n),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .abort_i           (abort),
      .checkpoint_valid_i(checkpoint_valid),
      .checkpoint_i      (checkpoint),
      .resume_i          (resume),
      .halted_i          (halted),
      .cpl_done_i        (cpl_done),
      .cpl_err_i         (cpl_err),
      .status_o          (seq_status),
      .iteration_o       (iteration),
      .iteration_done_o  (iteration_done),
      .busy_o            (unit_busy[UnitSeq]),
      .bld_clear_o       (bld_clear),
      .bld_discard_o     (bld_discard),
      .bld_err_clear_o   (bld_err_clear),
      .bld_bank_o        (bld_bank),
      .bld_clear_busy_i  (bld_clear_busy),
      .ing_cmd_valid_o   (ing_cmd_valid),
      .ing_cmd_ready_i   (ing_cmd_ready),
      .ing_cmd_o         (ing_cmd),
      .ing_done_i        (ing_done),
      .ing_admitted_i    (ing_admitted),
      .ing_crop_i        (ing_crop),
      .ing_nan_i         (ing_nan),
      .bld_cmd_valid_o   (bld_cmd_valid),
      .bld_cmd_ready_i   (bld_cmd_ready),
      .bld_cmd_o         (bld_cmd),
      .bld_done_i        (bld_done),
      .bld_fault_i       (bld_fault),
      .bld_status_i      (bld_status),
      .bld_start_found_i (bld_start_found),
      .bld_start_i       (bld_start),
      .bld_bus_err_i     (bld_bus_err),
      .bld_idle_i        (bld_idle),
      .ing_bld_busy_i    (ing_bld_busy),
      .bld_busy_i        (unit_busy[UnitBuild]),
      .smp_clear_o       (smp_clear),
      .smp_discard_o     (smp_discard),
      .smp_err_clear_o   (smp_err_clear),
      .smp_bank_o        (smp_bank),
      .smp_split_o       (smp_split),
      .cache_clear_busy_i(cache_clear_busy),
      .max_clear_busy_i  (max_clear_busy),
      .topk_clear_busy_i (topk_clear_busy),
      .rbk_cmd_valid_o   (rbk_cmd_valid),
      .rbk_cmd_ready_i   (rbk_cmd_ready),
      .rbk_cmd_o         (rbk_cmd),
      .ctr_valid_i       (ctr_valid),
      .ctr_ready_o       (ctr_ready),
      .ctr_i             (ctr),
      .qry_valid_o       (qry_valid),
      .qry_ready_i       (qry_ready),
      .qry_o             (qry),
      .qdone_valid_i     (qdone_valid),
      .qdone_i           (qdone),
      .retire_valid_i    (retire_valid),
      .retire_tag_i      (retire_tag),
      .walk_valid_o      (walk_valid),
      .walk_ready_i      (walk_ready),
      .sample_valid_i    (sample_valid),
      .sample_ready_o    (sample_ready),
      .sample_i          (sample),
      .fin_valid_o       (fin_valid),
      .fin_ready_i       (fin_ready),
      .fin_tag_o         (fin_tag),
      .cache_cmd_valid_o (cache_cmd_valid),
      .cache_cmd_o       (cache_cmd),
      .cache_flush_o     (cache_flush),
      .cache_drop_o      (cache_drop),
      .cache_idle_i      (cache_idle),
      .out_cmd_valid_o   (out_cmd_valid),
      .out_cmd_ready_i   (out_cmd_ready),
      .out_cmd_o         (out_cmd),
      .smp_valid_o       (smp_valid),
      .smp_ready_i       (smp_ready),
      .smp_o             (smp),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl),
      .cpl_buserr_o      (cpl_buserr),
      .smp_bus_err_i     (smp_bus_err),
      .smp_idle_i        (smp_idle),
      .ing_rbk_busy_i    (ing_rbk_busy),
      .cache_busy_i      (unit_busy[UnitCache]),
      .out_busy_i        (unit_busy[UnitOut]),
      .rd_pending_i      (rd_pending),
      .wr_pending_i      (wr_pending),
      .bld_start_o       (bld_start_event),
      .handoff_o         (handoff),
      .bld_phase_o       (bld_phase),
      .smp_phase_o       (smp_phase)
  );

  hfps_out #(
      .CFG         (CFG),
      .cmd_t       (out_cmd_t),
      .out_sample_t(out_sample_t),
      .row_entry_t (row_entry_t),
      .cpl_t       (cpl_t),
      .wr_req_t    (wr_req_t),
      .wr_dat_t    (wr_dat_t),
      .wr_rsp_t    (wr_rsp_t)
  ) u_out (
      .clk_i         (unit_clk[UnitOut]),
      .rst_ni        (rst_n),
      .discard_i     (smp_discard),
      .cmd_valid_i   (out_cmd_valid),
      .cmd_ready_o   (out_cmd_ready),
      .cmd_i         (out_cmd),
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
      .cpl_resp_o    (cpl_resp),
      .wr_req_valid_o(wr_req_valid[WrPortOut]),
      .wr_req_ready_i(wr_req_ready[WrPortOut]),
      .wr_req_o      (wr_req[WrPortOut]),
      .wr_dat_valid_o(wr_dat_valid[WrPortOut]),
      .wr_dat_ready_i(wr_dat_ready[WrPortOut]),
      .wr_dat_o      (wr_dat[WrPortOut]),
      .wr_rsp_valid_i(wr_rsp_valid[WrPortOut]),
      .wr_rsp_i      (wr_rsp),
      .busy_o        (unit_busy[UnitOut])
  );

`ifndef SYNTHESIS
  a_rd_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(rd_rsp_valid));
  a_wr_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(wr_rsp_valid));
  a_idle_gated :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    rst_n && !jobs_held && !(|unit_busy) && !(|unit_wake) |-> unit_en == '0);
  a_port_idle_slots :
  assert property (@(posedge clk_i) disable iff (!rst_n) mem_idle |-> bld_idle && smp_idle);
  a_smp_units_apart :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !seq_status.smp_busy |-> !rd_req_valid[RdPortCache] && !rd_req_valid[RdPortReadback]);

  // fatal cause meets request
  logic stage_at_fatal_q;
  logic stage_at_bld_fatal_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stage_at_fatal_q <= 1'b0;
      stage_at_bld_fatal_q <= 1'b0;
    end else begin
      if (u_seq.fatal) begin
        stage_at_fatal_q <= u_mport.ar_stage_valid_q || u_mport.aw_stage_valid_q;
      end
      if (u_seq.u_bslot.fatal) begin
        stage_at_bld_fatal_q <= u_mport.ar_stage_valid_q || u_mport.aw_stage_valid_q;
      end
    end
  end

  cp_drain_exact :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    smp_clear && smp_discard && stage_at_fatal_q);
  cp_bld_drain_exact :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    bld_clear && bld_discard && stage_at_bld_fatal_q);
  cp_slots_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    bld_phase == PhaseBuild && smp_phase == PhaseSample);
`endif

endmodule
