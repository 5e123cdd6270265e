module hfps_seq_fv
  import hfps_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register block
    input logic                 job_valid_i,
    input job_t                 job_i,
    input logic                 abort_i,
    input logic                 checkpoint_valid_i,
    input logic [CountBits-1:0] checkpoint_i,
    input logic                 resume_i,
    input logic                 halted_i,
    input logic                 cpl_done_i,
    input logic                 cpl_err_i,

    // build slot
    input logic                 bld_clear_busy_i,
    input logic                 ing_cmd_ready_i,
    input logic                 ing_done_i,
    input logic [CountBits-1:0] ing_admitted_i,
    input logic [CountBits-1:0] ing_crop_i,
    input logic [CountBits-1:0] ing_nan_i,
    input logic                 bld_cmd_ready_i,
    input logic                 bld_done_i,
    input logic                 bld_fault_i,
    input status_e              bld_status_i,
    input logic                 bld_start_found_i,
    input point_t               bld_start_i,
    input bus_err_t             bld_bus_err_i,
    input logic                 bld_idle_i,
    input logic                 ing_bld_busy_i,
    input logic                 bld_busy_i,

    // sample slot
    input logic                 cache_clear_busy_i,
    input logic                 max_clear_busy_i,
    input logic                 topk_clear_busy_i,
    input logic                 rbk_cmd_ready_i,
    input logic                 ctr_valid_i,
    input point_t               ctr_i,
    input logic                 qry_ready_i,
    input logic                 qdone_valid_i,
    input qdone_t               qdone_i,
    input logic                 retire_valid_i,
    input tag_t                 retire_tag_i,
    input logic                 walk_ready_i,
    input logic                 sample_valid_i,
    input sample_t              sample_i,
    input logic                 fin_ready_i,
    input logic                 cache_idle_i,
    input logic                 out_cmd_ready_i,
    input logic                 smp_ready_i,
    input logic                 cpl_ready_i,
    input bus_err_t             smp_bus_err_i,
    input logic                 smp_idle_i,
    input logic                 ing_rbk_busy_i,
    input logic                 cache_busy_i,
    input logic                 out_busy_i,
    input logic                 rd_pending_i,
    input logic [  WrPorts-1:0] wr_pending_i
);

  localparam int unsigned SerialBits = 4;

  logic                 job_ready;
  seq_status_t          status;
  logic [CountBits-1:0] iteration;
  logic                 iteration_done;
  logic                 busy;
  logic                 bld_clear;
  logic                 bld_discard;
  logic                 bld_err_clear;
  bank_t                bld_bank;
  logic                 ing_cmd_valid;
  ingest_cmd_t          ing_cmd;
  logic                 bld_cmd_valid;
  build_cmd_t           bld_cmd;
  logic                 smp_clear;
  logic                 smp_discard;
  logic                 smp_err_clear;
  bank_t                smp_bank;
  split_t               smp_split;
  logic                 rbk_cmd_valid;
  ingest_cmd_t          rbk_cmd;
  logic                 ctr_ready;
  logic                 qry_valid;
  query_t               qry;
  logic                 walk_valid;
  logic                 sample_ready;
  logic                 fin_valid;
  tag_t                 fin_tag;
  logic                 cache_cmd_valid;
  cache_cmd_t           cache_cmd;
  logic                 cache_flush;
  logic                 cache_drop;
  logic                 out_cmd_valid;
  out_cmd_t             out_cmd;
  logic                 smp_valid;
  out_sample_t          smp;
  logic                 cpl_valid;
  cpl_t                 cpl;
  bus_err_t             cpl_buserr;
  logic                 bld_start;
  logic                 handoff;
  phase_e               bld_phase;
  phase_e               smp_phase;

  hfps_seq #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready),
      .job_i             (job_i),
      .abort_i           (abort_i),
      .checkpoint_valid_i(checkpoint_valid_i),
      .checkpoint_i      (checkpoint_i),
      .resume_i          (resume_i),
      .halted_i          (halted_i),
      .cpl_done_i        (cpl_done_i),
      .cpl_err_i         (cpl_err_i),
      .status_o          (status),
      .iteration_o       (iteration),
      .iteration_done_o  (iteration_done),
      .busy_o            (busy),
      .bld_clear_o       (bld_clear),
      .bld_discard_o     (bld_discard),
      .bld_err_clear_o   (bld_err_clear),
      .bld_bank_o        (bld_bank),
      .bld_clear_busy_i  (bld_clear_busy_i),
      .ing_cmd_valid_o   (ing_cmd_valid),
      .ing_cmd_ready_i   (ing_cmd_ready_i),
      .ing_cmd_o         (ing_cmd),
      .ing_done_i        (ing_done_i),
      .ing_admitted_i    (ing_admitted_i),
      .ing_crop_i        (ing_crop_i),
      .ing_nan_i         (ing_nan_i),
      .bld_cmd_valid_o   (bld_cmd_valid),
      .bld_cmd_ready_i   (bld_cmd_ready_i),
      .bld_cmd_o         (bld_cmd),
      .bld_done_i        (bld_done_i),
      .bld_fault_i       (bld_fault_i),
      .bld_status_i      (bld_status_i),
      .bld_start_found_i (bld_start_found_i),
      .bld_start_i       (bld_start_i),
      .bld_bus_err_i     (bld_bus_err_i),
      .bld_idle_i        (bld_idle_i),
      .ing_bld_busy_i    (ing_bld_busy_i),
      .bld_busy_i        (bld_busy_i),
      .smp_clear_o       (smp_clear),
      .smp_discard_o     (smp_discard),
      .smp_err_clear_o   (smp_err_clear),
      .smp_bank_o        (smp_bank),
      .smp_split_o       (smp_split),
      .cache_clear_busy_i(cache_clear_busy_i),
      .max_clear_busy_i  (max_clear_busy_i),
      .topk_clear_busy_i (topk_clear_busy_i),
      .rbk_cmd_valid_o   (rbk_cmd_valid),
      .rbk_cmd_ready_i   (rbk_cmd_ready_i),
      .rbk_cmd_o         (rbk_cmd),
      .ctr_valid_i       (ctr_valid_i),
      .ctr_ready_o       (ctr_ready),
      .ctr_i             (ctr_i),
      .qry_valid_o       (qry_valid),
      .qry_ready_i       (qry_ready_i),
      .qry_o             (qry),
      .qdone_valid_i     (qdone_valid_i),
      .qdone_i           (qdone_i),
      .retire_valid_i    (retire_valid_i),
      .retire_tag_i      (retire_tag_i),
      .walk_valid_o      (walk_valid),
      .walk_ready_i      (walk_ready_i),
      .sample_valid_i    (sample_valid_i),
      .sample_ready_o    (sample_ready),
      .sample_i          (sample_i),
      .fin_valid_o       (fin_valid),
      .fin_ready_i       (fin_ready_i),
      .fin_tag_o         (fin_tag),
      .cache_cmd_valid_o (cache_cmd_valid),
      .cache_cmd_o       (cache_cmd),
      .cache_flush_o     (cache_flush),
      .cache_drop_o      (cache_drop),
      .cache_idle_i      (cache_idle_i),
      .out_cmd_valid_o   (out_cmd_valid),
      .out_cmd_ready_i   (out_cmd_ready_i),
      .out_cmd_o         (out_cmd),
      .smp_valid_o       (smp_valid),
      .smp_ready_i       (smp_ready_i),
      .smp_o             (smp),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready_i),
      .cpl_o             (cpl),
      .cpl_buserr_o      (cpl_buserr),
      .smp_bus_err_i     (smp_bus_err_i),
      .smp_idle_i        (smp_idle_i),
      .ing_rbk_busy_i    (ing_rbk_busy_i),
      .cache_busy_i      (cache_busy_i),
      .out_busy_i        (out_busy_i),
      .rd_pending_i      (rd_pending_i),
      .wr_pending_i      (wr_pending_i),
      .bld_start_o       (bld_start),
      .handoff_o         (handoff),
      .bld_phase_o       (bld_phase),
      .smp_phase_o       (smp_phase)
  );

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started != !rst_ni);

  logic take;
  logic record;

  assign take   = job_valid_i && job_ready;
  assign record = cpl_valid && cpl_ready_i;

  // jobs in flight, records handed and answered, the held job and the slots
  logic [          2:0] held_q;
  logic [SerialBits-1:0] taken_q;
  logic [SerialBits-1:0] recorded_q;
  logic                 cpl_open_q;
  logic                 job_wait_q;
  job_t                 job_q;
  logic                 halted_q;
  logic                 cpl_error_q;
  logic                 region_hold_q;
  logic                 bld_using_q;
  logic                 smp_held_q;
  logic                 released_q;
  logic                 ing_open_q;
  logic                 ing_ended_q;
  logic                 bld_open_q;
  logic                 beside_q;
  logic                 completed_q;
  logic                 was_halted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      taken_q       <= '0;
      recorded_q    <= '0;
      cpl_open_q    <= 1'b0;
      job_wait_q    <= 1'b0;
      job_q         <= '0;
      halted_q      <= 1'b0;
      cpl_error_q   <= 1'b0;
      region_hold_q <= 1'b0;
      bld_using_q   <= 1'b0;
      smp_held_q    <= 1'b0;
      released_q    <= 1'b0;
      was_halted_q  <= 1'b0;
      ing_open_q    <= 1'b0;
      ing_ended_q   <= 1'b0;
      bld_open_q    <= 1'b0;
      beside_q      <= 1'b0;
      completed_q   <= 1'b0;
    end else begin
      held_q      <= held_q + 3'(take) - 3'(cpl_done_i);
      taken_q     <= taken_q + SerialBits'(take);
      recorded_q  <= recorded_q + SerialBits'(record);
      job_wait_q  <= job_valid_i && !job_ready;
      job_q       <= job_i;
      halted_q    <= halted_i;
      cpl_error_q <= cpl_done_i && cpl_err_i;
      if (record) begin
        cpl_open_q <= 1'b1;
      end else if (cpl_done_i) begin
        cpl_open_q <= 1'b0;
      end

      // a serialized job taken behind a job whose record has no response yet
      if (take && job_i.serial && held_q != '0 && !cpl_done_i) begin
        region_hold_q <= 1'b1;
      end else if (cpl_done_i) begin
        region_hold_q <= 1'b0;
      end

      if (region_hold_q && cpl_done_i) begin
        released_q <= 1'b1;
      end else if (take) begin
        released_q <= 1'b0;
      end
      was_halted_q <= was_halted_q || halted_i;
      beside_q     <= beside_q || (bld_clear && !bld_discard && smp_held_q);
      completed_q  <= completed_q || (record && cpl.status <= 8'(StatusOkDrops));

      // build-slot commands open until their done pulse or the slot's clear
      if (bld_clear || ing_done_i) begin
        ing_open_q <= 1'b0;
      end else if (ing_cmd_valid && ing_cmd_ready_i) begin
        ing_open_q <= 1'b1;
      end
      if (bld_clear || (ing_cmd_valid && ing_cmd_ready_i)) begin
        ing_ended_q <= 1'b0;
      end else if (ing_done_i) begin
        ing_ended_q <= 1'b1;
      end
      if (bld_clear || bld_done_i) begin
        bld_open_q <= 1'b0;
      end else if (bld_cmd_valid && bld_cmd_ready_i) begin
        bld_open_q <= 1'b1;
      end

      // the builder works on its bank from the start clear until the handoff
      if (handoff) begin
        bld_using_q <= 1'b0;
      end else if (bld_clear) begin
        bld_using_q <= 1'b1;
      end

      // the sample slot holds its bank from the cycle after the handoff until the response
      if (handoff) begin
        smp_held_q <= 1'b1;
      end else if (cpl_done_i) begin
        smp_held_q <= 1'b0;
      end
    end
  end

  // the register block holds an offered job, numbers the tags in descriptor order and marks
  // only a job that passed its checks as serial
  m_job_hold :
  assume property (@(posedge clk_i) !started || !job_wait_q || (job_valid_i && job_i == job_q));
  m_job_tag :
  assume property (@(posedge clk_i) !job_valid_i || job_i.tag == 32'(taken_q));
  m_serial_checked :
  assume property (@(posedge clk_i) !job_valid_i || !job_i.serial || job_i.status == '0);

  // short jobs
  m_job_size :
  assume property (@(posedge clk_i) !job_valid_i || (job_i.m <= CountBits'(2) && job_i.n <= CountBits'(3)
      && job_i.m != '0 && job_i.n != '0 && job_i.k <= KBits'(2)));

  // the ingest unit ends only an open input read, and the builder finishes or faults only an
  // open build whose input has ended
  m_ing_done :
  assume property (@(posedge clk_i) !ing_done_i || ing_open_q);
  m_bld_done :
  assume property (@(posedge clk_i) !bld_done_i || (bld_open_q && ing_ended_q));
  m_bld_fault :
  assume property (@(posedge clk_i) !bld_fault_i || bld_open_q);

  // one response per record, the queue halts after a record error and only then
  m_cpl_done :
  assume property (@(posedge clk_i) !cpl_done_i || cpl_open_q);
  m_cpl_err :
  assume property (@(posedge clk_i) !cpl_err_i || cpl_done_i);
  m_halt_rise :
  assume property (@(posedge clk_i) !started || halted_q || !halted_i || cpl_error_q);
  m_halt_on_error :
  assume property (@(posedge clk_i) !started || !cpl_error_q || halted_i);

`ifdef FV_COUNT
  // at most two jobs in flight
  a_two_jobs :
  assert property (@(posedge clk_i) !rst_ni || held_q <= 3'd2);
`endif

`ifdef FV_BANK
  // the builder's bank is never the sample slot's while both are in use
  a_bank_apart :
  assert property (@(posedge clk_i) !rst_ni || !(bld_using_q || bld_clear) || !smp_held_q
      || bld_bank != smp_bank);
`endif

`ifdef FV_ORDER
  // records leave in descriptor order, one per job
  a_record_order :
  assert property (@(posedge clk_i) !rst_ni || !record || cpl.tag == 32'(recorded_q));
  a_record_once :
  assert property (@(posedge clk_i) !rst_ni || !record || !cpl_open_q);
`endif

`ifdef FV_REGION
  // a serialized job stays quiet in the build slot until the earlier record's response
  a_region_quiet :
  assert property (@(posedge clk_i) !rst_ni || !region_hold_q
      || !(bld_clear || bld_err_clear || bld_start || bld_cmd_valid || ing_cmd_valid));
`endif

  c_two_jobs :
  cover property (@(posedge clk_i) rst_ni && held_q == 3'd2);
  c_second_record :
  cover property (@(posedge clk_i) rst_ni && record && recorded_q == SerialBits'(1));
  c_two_completed :
  cover property (@(posedge clk_i) rst_ni && record && cpl.status <= 8'(StatusOkDrops) && completed_q
      && beside_q);
  c_build_beside :
  cover property (@(posedge clk_i) rst_ni && bld_clear && smp_held_q);
  c_region_hold :
  cover property (@(posedge clk_i) rst_ni && region_hold_q && cpl_done_i);
  c_region_start :
  cover property (@(posedge clk_i) rst_ni && released_q && bld_start);
  c_halt_handoff :
  cover property (@(posedge clk_i) rst_ni && handoff && was_halted_q && !halted_i);

endmodule
