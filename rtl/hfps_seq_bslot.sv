module hfps_seq_bslot #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = hfps_pkg::job_t,
    parameter type job_ctx_t = hfps_pkg::job_ctx_t,
    parameter type ingest_cmd_t = hfps_pkg::ingest_cmd_t,
    parameter type build_cmd_t = hfps_pkg::build_cmd_t,
    localparam int unsigned BankW = $clog2(CFG.banks)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            job_valid_i,
    output logic                                            job_ready_o,
    input  job_t                                            job_i,
    input  logic                                            abort_i,
    input  logic                                            halted_i,
    input  logic                                            cpl_done_i,
    input  logic                                            cpl_err_i,
    input  logic                                            smp_empty_i,
    output hfps_seq_pkg::bstate_e                           state_o,
    output hfps_seq_pkg::bstate_e                           state_next_o,
    output logic                                            handoff_next_o,
    output logic                                            handoff_o,
    output job_ctx_t                                        ctx_o,
    output logic                  [                   31:0] cycles_o,
    output logic                  [                   31:0] tag_o,
    output logic                                            bld_start_o,
    output logic                                            bld_clear_o,
    output logic                                            bld_discard_o,
    output logic                                            bld_err_clear_o,
    output logic                  [              BankW-1:0] bld_bank_o,
    input  logic                                            bld_clear_busy_i,
    output logic                                            ing_cmd_valid_o,
    input  logic                                            ing_cmd_ready_i,
    output ingest_cmd_t                                     ing_cmd_o,
    input  logic                                            ing_done_i,
    input  logic                  [hfps_pkg::CountBits-1:0] ing_admitted_i,
    input  logic                  [hfps_pkg::CountBits-1:0] ing_crop_i,
    input  logic                  [hfps_pkg::CountBits-1:0] ing_nan_i,
    output logic                                            bld_cmd_valid_o,
    input  logic                                            bld_cmd_ready_i,
    output build_cmd_t                                      bld_cmd_o,
    input  logic                                            bld_done_i,
    input  logic                                            bld_fault_i,
    input  hfps_pkg::status_e                               bld_status_i,
    input  logic                                            bld_start_found_i,
    input  hfps_pkg::point_t                                bld_start_i,
    input  hfps_pkg::bus_err_t                              bld_bus_err_i,
    input  logic                                            bld_idle_i,
    input  logic                                            build_pending_i,
    input  logic                                            ing_bld_busy_i,
    input  logic                                            bld_busy_i
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  localparam int unsigned CyclesLowBits = 8;
  localparam int unsigned CyclesHighBits = 32 - CyclesLowBits;

  typedef logic [BankW-1:0] slot_bank_t;

  bstate_e                     state_q;
  bstate_e                     state_d;

  // job held by the slot
  job_t                        job_q;
  logic        [         31:0] tag_q;
  slot_bank_t                  bank_q;
  slot_bank_t                  bank_next_q;
  status_e                     status_q;
  logic                        started_q;
  logic                        held_start_q;
  logic                        restart_q;
  logic        [CountBits-1:0] admitted_q;
  logic        [CountBits-1:0] crop_q;
  logic        [CountBits-1:0] nan_q;
  point_t                      start_q;
  logic                        ing_done_q;
  logic                        bld_done_q;
  logic        [         31:0] cycles_q;

  // commands
  logic                        ing_cmd_valid_q;
  ingest_cmd_t                 ing_cmd_q;
  logic                        bld_cmd_valid_q;
  build_cmd_t                  bld_cmd_q;

  // registered controls
  logic                        job_ready_q;
  logic                        bld_start_q;
  logic                        bld_clear_q;
  logic                        bld_discard_q;
  logic                        bld_err_clear_q;
  logic                        idle_q;
  logic                        clear_wait_q;
  logic                        fence_q;

  // events and decodes
  logic                        job_take;
  logic                        building;
  logic                        clearing;
  logic                        draining;
  logic                        restart;
  logic                        handoff;
  logic                        handoff_next;
  logic                        handoff_q;
  logic                        fence_open;
  logic                        few_points;
  logic                        start_event;
  logic                        build_start_q;
  logic                        cause;
  logic                        fatal;
  logic                        fatal_seen;
  status_e                     fatal_status;
  logic                        drained;

  assign job_take = job_valid_i && job_ready_q;
  assign building = (state_q == BClear) || (state_q == BClearWait) || (state_q == BBuild)
                 || (state_q == BFence);
  assign clearing = (state_q == BClear);
  assign draining = (state_q == BDrain);
  assign restart = cpl_done_i && cpl_err_i && building;
  assign fence_open = bld_idle_i && !build_pending_i && !cause;
  assign few_points = !bld_start_found_i || (admitted_q < job_q.m);

  // the handoff is decided a cycle ahead, so that its pulse is a register and falls in the last
  // cycle of both slots' old phases, and an abort in the handoff cycle goes with the context
  assign handoff_next = (state_q == BHand) && smp_empty_i && !halted_i && !handoff_q;
  assign handoff = handoff_q;

  hfps_seq_fatal u_fatal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .running_i     (building),
      .clearing_i    (clearing),
      .draining_i    (draining),
      .start_i       (job_take),
      .commit_i      (1'b0),
      .abort_i       (abort_i),
      .bus_err_i     (bld_bus_err_i.valid),
      .fault_i       (bld_fault_i),
      .fault_status_i(bld_status_i),
      .idle_i        (bld_idle_i),
      .busy_i        (ing_bld_busy_i || bld_busy_i),
      .cause_o       (cause),
      .fatal_o       (fatal),
      .fatal_seen_o  (fatal_seen),
      .fatal_status_o(fatal_status),
      .drained_o     (drained)
  );

  // next state
  always_comb begin
    state_d = state_q;
    if (fatal || restart) begin
      state_d = BDrain;
    end else begin
      unique case (state_q)
        BIdle: begin
          if (job_take) begin
            if (job_i.status != '0) begin
              state_d = BHand;
            end else if (job_i.serial) begin
              state_d = BSerial;
            end else if (cpl_done_i && cpl_err_i) begin
              state_d = BHold;
            end else begin
              state_d = BClear;
            end
          end
        end

        BSerial: begin
          if (smp_empty_i && !halted_i) begin
            state_d = BClear;
          end
        end

        BClear: begin
          state_d = BClearWait;
        end

        BClearWait: begin
          if (!bld_clear_busy_i) begin
            state_d = BBuild;
          end
        end

        BBuild: begin
          if (ing_done_q && bld_done_q) begin
            state_d = BFence;
          end
        end

        BFence: begin
          if (fence_open) begin
            state_d = BHand;
          end
        end

        BHand: begin
          if (handoff) begin
            state_d = BIdle;
          end
        end

        BDrain: begin
          if (drained) begin
            state_d = BDrainClear;
          end
        end

        BDrainClear: begin
          state_d = BDrainWait;
        end

        BDrainWait: begin
          if (!bld_clear_busy_i) begin
            state_d = (restart_q && !abort_i) ? BHold : BHand;
          end
        end

        BHold: begin
          if (abort_i) begin
            state_d = BHand;
          end else if (!halted_i) begin
            state_d = BClear;
          end
        end

        default: begin
          state_d = BIdle;
        end
      endcase
    end
  end

  assign start_event = (state_d == BClear)
                    || ((state_q == BIdle) && ((state_d == BHand) || (state_d == BHold)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BIdle;
      handoff_q <= 1'b0;
      job_ready_q <= 1'b1;
      bld_start_q <= 1'b0;
      build_start_q <= 1'b0;
      bld_clear_q <= 1'b0;
      bld_discard_q <= 1'b0;
      bld_err_clear_q <= 1'b0;
      idle_q <= 1'b1;
      clear_wait_q <= 1'b0;
      fence_q <= 1'b0;
    end else begin
      state_q <= state_d;
      handoff_q <= handoff_next;
      // The ready leaves as a register, so it takes the halt a cycle ahead from the failing
      // record response that raises it. It rises a cycle late after the host clears the halt.
      job_ready_q <= (state_d == BIdle) && !halted_i && !(cpl_done_i && cpl_err_i);
      bld_start_q <= start_event;
      // the start and handoff cycles are loaded a cycle late, to keep the state decode off the counter
      build_start_q <= start_event && ((state_d == BClear) || (state_d == BHold));
      bld_clear_q <= (state_d == BClear) || (state_d == BDrainClear);
      bld_discard_q <= (state_d == BDrain) || (state_d == BDrainClear);
      bld_err_clear_q <= (state_d == BClear);
      idle_q <= (state_d == BIdle);
      clear_wait_q <= (state_d == BClearWait);
      fence_q <= (state_d == BFence);
    end
  end

  // bank of each taken job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      bank_next_q <= '0;
    end else if (job_take) begin
      bank_q <= bank_next_q;
      bank_next_q <= (bank_next_q == slot_bank_t'(CFG.banks - 1)) ? '0 : bank_next_q + 1'b1;
    end
  end

  // own copy of the build command, so that the builder's decode does not load job_q
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_cmd_q <= '0;
    end else if (job_take) begin
      bld_cmd_q <= '0;
      bld_cmd_q.split <= job_i.split;
      bld_cmd_q.start <= job_i.start;
      bld_cmd_q.page_coord_addr <= job_i.page_coord_addr;
      bld_cmd_q.page_dist_addr <= job_i.page_dist_addr;
    end
  end

  // The job, the start point and the ingest command load under registered state decodes alone,
  // so that neither the job handshake nor a record response reaches their wide enables. The job
  // follows the offered one while the slot is idle, and only its tag, which the status shows,
  // waits for the take. The command loads in every cycle of the clear wait, and its valid rises
  // only in the build. A start point loaded in a fence that fails is never read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      tag_q <= '0;
      start_q <= '0;
      ing_cmd_q <= '0;
    end else begin
      if (idle_q) begin
        job_q <= job_i;
      end
      if (job_take) begin
        tag_q <= job_i.tag;
      end
      if (job_take || bld_err_clear_q) begin
        start_q <= '0;
      end else if (fence_q) begin
        start_q <= bld_start_i;
      end
      if (clear_wait_q) begin
        ing_cmd_q.addr <= job_q.input_addr;
        ing_cmd_q.count <= job_q.n;
        ing_cmd_q.format <= job_q.format;
        ing_cmd_q.scale <= job_q.scale;
        ing_cmd_q.ox <= job_q.ox;
        ing_cmd_q.oy <= job_q.oy;
        ing_cmd_q.oz <= job_q.oz;
        ing_cmd_q.readback <= 1'b0;
      end
    end
  end

  // A job taken in the cycle of a failing record response has started, so it counts while held
  // and after an abort there, and the count begins again when it leaves the hold to build.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_start_q <= 1'b0;
    end else if (job_take) begin
      held_start_q <= (state_d == BHold);
    end
  end

  // job cycles up to the handoff
  // The low bits count alone, and their carry selects the increment of the upper bits, which is
  // registered a cycle after they change. The next carry is always further away than that.
  logic [CyclesLowBits:0] cycles_low_next;
  logic [CyclesHighBits-1:0] cycles_high_up_q;

  assign cycles_low_next = {1'b0, cycles_q[CyclesLowBits-1:0]} + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_high_up_q <= CyclesHighBits'(1);
    end else begin
      cycles_high_up_q <= cycles_q[31:CyclesLowBits] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (job_take) begin
      cycles_q <= '0;
    end else if (build_start_q) begin
      cycles_q <= 32'd2;
    end else if ((started_q || held_start_q) && (state_q != BIdle)) begin
      cycles_q[CyclesLowBits-1:0] <= cycles_low_next[CyclesLowBits-1:0];
      if (cycles_low_next[CyclesLowBits]) begin
        cycles_q[31:CyclesLowBits] <= cycles_high_up_q;
      end
    end
  end

  // build sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= StatusOk;
      started_q <= 1'b0;
      restart_q <= 1'b0;
      admitted_q <= '0;
      crop_q <= '0;
      nan_q <= '0;
      ing_done_q <= 1'b0;
      bld_done_q <= 1'b0;
      ing_cmd_valid_q <= 1'b0;
      bld_cmd_valid_q <= 1'b0;
    end else begin
      if (ing_cmd_valid_q && ing_cmd_ready_i) begin
        ing_cmd_valid_q <= 1'b0;
      end
      if (bld_cmd_valid_q && bld_cmd_ready_i) begin
        bld_cmd_valid_q <= 1'b0;
      end

      // counts of the first done, kept even if a fault ends the build there
      if (ing_done_i && !ing_done_q && building) begin
        ing_done_q <= 1'b1;
        admitted_q <= ing_admitted_i;
        crop_q <= ing_crop_i;
        nan_q <= ing_nan_i;
      end

      // The entry clear acts on its registered decode alone, also when a failing record response
      // falls in its cycle, so a job stopped there has started and counts its cycles.
      if (bld_err_clear_q) begin
        started_q <= 1'b1;
        restart_q <= 1'b0;
        admitted_q <= '0;
        crop_q <= '0;
        nan_q <= '0;
        ing_done_q <= 1'b0;
        bld_done_q <= 1'b0;
      end

      // an abort that meets the record's write error fails the job instead of restarting it
      if (restart && !fatal) begin
        if (abort_i) begin
          status_q <= StatusAborted;
        end else begin
          restart_q <= 1'b1;
        end
      end

      // A cycle that stops the build skips the steps below, which the drain and the failed status
      // or the restart make void. Neither stop acts outside the clear, build and fence states.
      if (!fatal && !restart) begin
        case (state_q)
          BIdle: begin
            if (job_take) begin
              status_q <= status_e'(job_i.status);
              started_q <= 1'b0;
              restart_q <= 1'b0;
              admitted_q <= '0;
              crop_q <= '0;
              nan_q <= '0;
            end
          end

          BClearWait: begin
            if (!bld_clear_busy_i) begin
              bld_cmd_valid_q <= 1'b1;
            end
          end

          // points after build command
          BBuild: begin
            if (bld_cmd_valid_q && bld_cmd_ready_i) begin
              ing_cmd_valid_q <= 1'b1;
            end
            if (bld_done_i) begin
              bld_done_q <= 1'b1;
            end
          end

          BFence: begin
            if (fence_open && few_points) begin
              status_q <= StatusFewPoints;
            end
          end

          BHand: begin
            if (abort_i && (status_q == StatusOk)) begin
              status_q <= StatusAborted;
            end
          end

          BDrain, BDrainWait: begin
            if (abort_i && restart_q) begin
              restart_q <= 1'b0;
              status_q  <= StatusAborted;
            end
          end

          BDrainClear: begin
            ing_cmd_valid_q <= 1'b0;
            bld_cmd_valid_q <= 1'b0;
            if (abort_i && restart_q) begin
              restart_q <= 1'b0;
              status_q  <= StatusAborted;
            end
          end

          BHold: begin
            if (abort_i) begin
              status_q <= StatusAborted;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // job context
  always_comb begin
    ctx_o = '0;
    ctx_o.job = job_q;
    ctx_o.bank = bank_q;
    if (fatal_seen) begin
      ctx_o.status = fatal_status;
    end else if (abort_i && (status_q == StatusOk)) begin
      ctx_o.status = StatusAborted;
    end else begin
      ctx_o.status = status_q;
    end
    ctx_o.admitted = admitted_q;
    ctx_o.crop = crop_q;
    ctx_o.nan = nan_q;
    ctx_o.start = start_q;
    ctx_o.bus_err = started_q ? bld_bus_err_i : '0;
  end

  assign state_o = state_q;
  assign state_next_o = state_d;
  assign handoff_next_o = handoff_next;
  assign handoff_o = handoff;
  assign cycles_o = cycles_q;
  assign tag_o = tag_q;
  assign job_ready_o = job_ready_q;
  assign bld_start_o = bld_start_q;
  assign bld_clear_o = bld_clear_q;
  assign bld_discard_o = bld_discard_q;
  assign bld_err_clear_o = bld_err_clear_q;
  assign bld_bank_o = bank_q;
  assign ing_cmd_valid_o = ing_cmd_valid_q;
  assign ing_cmd_o = ing_cmd_q;
  assign bld_cmd_valid_o = bld_cmd_valid_q;
  assign bld_cmd_o = bld_cmd_q;

`ifndef SYNTHESIS
  a_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ready_q |-> state_q == BIdle);
  a_ready_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ready_q |-> !halted_i);
  a_controls_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bld_err_clear_q == (state_q == BClear)
    && idle_q == (state_q == BIdle) && clear_wait_q == (state_q == BClearWait) && fence_q == (state_q == BFence)
    && bld_clear_q == (state_q == BClear || state_q == BDrainClear)
    && bld_discard_q == (state_q == BDrain || state_q == BDrainClear));
  a_ing_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ing_cmd_valid_o && !ing_cmd_ready_i && !bld_clear_o |=> ing_cmd_valid_o && $stable(
      ing_cmd_o
  ));
  a_bld_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bld_cmd_valid_o && !bld_cmd_ready_i && !bld_clear_o |=> bld_cmd_valid_o && $stable(
      bld_cmd_o
  ));
  a_build_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != BIdle && $past(
      state_q != BIdle
  ) |-> $stable(
      bld_cmd_o
  ) && $stable(
      bld_bank_o
  ));
  a_start_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BFence && bld_start_found_i |-> bld_start_i.index == job_q.start);
  a_no_request_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BSerial || state_q == BHold || state_q == BHand
    |-> !ing_cmd_valid_o && !bld_cmd_valid_o && !bld_clear_o && !bld_discard_o);
  a_handoff_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handoff && started_q |-> bld_idle_i && !build_pending_i);
  a_failed_keeps_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BHand && status_q != StatusOk |=> state_q != BHand || $stable(
      status_q
  ));
  a_cycles_high_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cycles_q[CyclesLowBits-1:0] == '1 |-> cycles_high_up_q == cycles_q[31:CyclesLowBits] + 1'b1);
  a_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_q |-> tag_q == job_q.tag);
  a_take_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> state_q == BIdle && !fatal);
  a_drain_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == BDrainClear |-> bld_idle_i);

  cp_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == BHold && state_d == BClear);
  cp_abort_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BHand && abort_i && status_q == StatusOk);
  cp_build_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fatal && bld_fault_i);
`endif

endmodule
