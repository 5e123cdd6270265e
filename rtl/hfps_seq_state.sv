// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_state (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 fatal_i,
    input  logic                 handoff_i,
    input  logic                 job_error_i,
    input  logic                 clear_idle_i,
    input  logic                 out_cmd_take_i,
    input  logic                 single_sample_i,
    input  logic                 qry_valid_i,
    input  logic                 tag_complete_i,
    input  logic                 sample_take_i,
    input  logic                 checkpoint_hit_i,
    input  logic                 last_hit_i,
    input  logic                 cache_quiet_i,
    input  logic                 resume_i,
    input  logic                 pause_last_i,
    input  logic                 smp_valid_i,
    input  logic                 group_pending_i,
    input  logic                 group_end_i,
    input  logic                 commit_i,
    input  logic                 cpl_take_i,
    input  logic                 cpl_done_i,
    input  logic                 drained_i,
    output hfps_seq_pkg::state_e state_o,
    output hfps_seq_pkg::state_e state_next_o,
    output logic                 busy_o,
    output logic                 clear_o,
    output logic                 discard_o,
    output logic                 err_clear_o,
    output logic                 cache_flush_o,
    output logic                 cache_drop_o,
    output logic                 walk_state_o,
    output logic                 group_state_o,
    output logic                 group_next_o,
    output logic                 discard_next_o,
    output logic                 query_state_o,
    output hfps_pkg::phase_e     phase_next_o,
    output hfps_pkg::phase_e     phase_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  state_e state_q;
  state_e state_d;
  phase_e phase_d;

  // registered unit controls
  logic   busy_q;
  logic   clear_q;
  logic   discard_q;
  logic   err_clear_q;
  logic   cache_flush_q;
  logic   cache_drop_q;
  logic   walk_state_q;
  logic   group_state_q;
  logic   query_state_q;
  phase_e phase_q;

  // next state
  always_comb begin
    state_d = state_q;
    if (fatal_i) begin
      state_d = StDrain;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (handoff_i) begin
            state_d = job_error_i ? StFinish : StClear;
          end
        end

        StClear: begin
          state_d = StClearWait;
        end

        StClearWait: begin
          if (clear_idle_i) begin
            state_d = StOutCmd;
          end
        end

        StOutCmd: begin
          if (out_cmd_take_i) begin
            state_d = single_sample_i ? StDrop : StIterate;
          end
        end

        StIterate: begin
          if (!qry_valid_i && tag_complete_i) begin
            state_d = StWalk;
          end
        end

        StWalk: begin
          if (sample_take_i) begin
            if (checkpoint_hit_i) begin
              state_d = StFlush;
            end else if (last_hit_i) begin
              state_d = StDrop;
            end else begin
              state_d = StIterate;
            end
          end
        end

        StFlush: begin
          state_d = StFlushWait;
        end

        StFlushWait: begin
          if (cache_quiet_i) begin
            state_d = StPaused;
          end
        end

        StPaused: begin
          if (resume_i) begin
            state_d = pause_last_i ? StDrop : StIterate;
          end
        end

        StDrop: begin
          state_d = StDropWait;
        end

        StDropWait: begin
          if (cache_quiet_i && !smp_valid_i) begin
            state_d = group_pending_i ? StGroupCmd : StFinish;
          end
        end

        StGroupCmd: begin
          if (out_cmd_take_i) begin
            state_d = StGroup;
          end
        end

        StGroup: begin
          if (group_end_i) begin
            state_d = StDrop;
          end
        end

        StFinish: begin
          if (commit_i) begin
            state_d = StCpl;
          end
        end

        StCpl: begin
          if (cpl_take_i) begin
            state_d = StCplWait;
          end
        end

        StCplWait: begin
          if (cpl_done_i) begin
            state_d = StIdle;
          end
        end

        StDrain: begin
          if (drained_i) begin
            state_d = StDrainClear;
          end
        end

        StDrainClear: begin
          state_d = StDrainWait;
        end

        StDrainWait: begin
          if (clear_idle_i) begin
            state_d = StFinish;
          end
        end

        default: begin
          state_d = StIdle;
        end
      endcase
    end
  end

  // the ways into the group and drain states, without the transitions that wait for qdone
  assign group_next_o = !fatal_i && (((state_q == StGroupCmd) && out_cmd_take_i)
                                  || ((state_q == StGroup) && !group_end_i));
  assign discard_next_o = fatal_i || (state_q == StDrain);

  assign phase_d = phase_of(state_d, group_pending_i && (state_q != StGroup));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      clear_q <= 1'b0;
      discard_q <= 1'b0;
      err_clear_q <= 1'b0;
      cache_flush_q <= 1'b0;
      cache_drop_q <= 1'b0;
      walk_state_q <= 1'b0;
      group_state_q <= 1'b0;
      query_state_q <= 1'b0;
      phase_q <= PhaseIdle;
    end else begin
      busy_q <= (state_d != StIdle);
      clear_q <= (state_d == StClear) || (state_d == StDrainClear);
      discard_q <= (state_d == StDrain) || (state_d == StDrainClear);
      err_clear_q <= (state_d == StClear);
      cache_flush_q <= (state_d == StFlush);
      cache_drop_q <= (state_d == StDrop);
      walk_state_q <= (state_d == StWalk);
      group_state_q <= (state_d == StGroup);
      query_state_q <= (state_d == StOutCmd) || (state_d == StWalk) || (state_d == StPaused)
                    || (state_d == StGroup);
      phase_q <= phase_d;
    end
  end

  assign state_o = state_q;
  assign state_next_o = state_d;
  assign busy_o = busy_q;
  assign phase_next_o = phase_d;
  assign clear_o = clear_q;
  assign discard_o = discard_q;
  assign err_clear_o = err_clear_q;
  assign cache_flush_o = cache_flush_q;
  assign cache_drop_o = cache_drop_q;
  assign walk_state_o = walk_state_q;
  assign group_state_o = group_state_q;
  assign query_state_o = query_state_q;
  assign phase_o = phase_q;

`ifndef SYNTHESIS
  a_controls_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q == (state_q != StIdle) && err_clear_q == (state_q == StClear)
    && clear_q == (state_q == StClear || state_q == StDrainClear)
    && discard_q == (state_q == StDrain || state_q == StDrainClear)
    && cache_flush_q == (state_q == StFlush) && cache_drop_q == (state_q == StDrop)
    && walk_state_q == (state_q == StWalk) && group_state_q == (state_q == StGroup));
  a_next_decodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_next_o == (state_d == StGroup)
    && discard_next_o == (state_d == StDrain || state_d == StDrainClear));
  a_phase_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q == phase_of(
      state_q, group_pending_i
  ));

  // cover points
  cp_checkpoint_pause :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StFlushWait && state_d == StPaused);
  cp_checkpoint_resume :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StPaused && resume_i && !fatal_i);
`endif

endmodule
