module hfps_dist_out
  import hfps_pkg::*;
#(
    parameter type page_ret_t = hfps_pkg::page_ret_t,
    parameter type blkmax_t = hfps_pkg::blkmax_t,
    parameter type cand_t = hfps_pkg::cand_t,
    parameter type thresh_t = hfps_pkg::thresh_t,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned READY_COPIES = 1
) (
    input  logic                                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // sampled by disable iff
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      clear_i,
    input  logic                                      discard_i,
    input  logic                                      push_i,
    output logic      [READY_COPIES-1:0]              ready_o,
    input  tag_t                                      tag_i,
    input  logic      [    LineBits-1:0]              line_i,
    input  page_t                                     page_i,
    input  logic                                      fps_i,
    input  logic                                      write_i,
    input  mask_t                                     cand_i,
    input  dist_t     [       Lanes-1:0]              dval_i,
    input  logic      [       Lanes-1:0][IdxBits-1:0] index_i,
    input  key_t                                      best_key_i,
    input  coord_t                                    best_pos_i,
    output logic                                      ret_valid_o,
    input  logic                                      ret_ready_i,
    output page_ret_t                                 ret_o,
    output logic                                      upd_valid_o,
    input  logic                                      upd_ready_i,
    output blkmax_t                                   upd_o,
    output logic                                      cand_valid_o,
    input  logic                                      cand_ready_i,
    output cand_t                                     cand_o,
    input  thresh_t                                   thresh_i,
    output logic                                      retire_valid_o,
    output tag_t                                      retire_tag_o,
    output logic                                      busy_o
);

  localparam int unsigned RecCountBits = $clog2(DEPTH + 1);

  typedef logic [IdxBits-1:0] index_t;

  typedef struct packed {
    tag_t                tag;
    logic [LineBits-1:0] line;
    page_t               page;
    logic                fps;
    logic                write;
    logic                single;
    mask_t               cand;
    dist_t [Lanes-1:0]   dval;
    index_t [Lanes-1:0]  index;
    key_t                best_key;
    coord_t              best_pos;
  } record_t;

  // serialized item
  typedef struct packed {
    logic real_cand;
    logic last;
    tag_t tag;
    key_t key;
  } item_t;

  // record queue
  localparam int unsigned RecordBits = $bits(record_t);
  localparam int unsigned LoadCopies = 4;
  localparam int unsigned LoadPart = (RecordBits + LoadCopies - 1) / LoadCopies;

  record_t [       DEPTH-1:0]                 rec_q;
  record_t [       DEPTH-1:0]                 rec_next;
  logic    [RecCountBits-1:0]                 rec_count_q;
  logic    [RecCountBits-1:0]                 rec_count_next;
  // slot i holds a record, copied for each part of the record and kept apart
  // from the count, which leaves the count to the control
  (* keep *)
  logic    [       DEPTH-1:0][LoadCopies-1:0] rec_filled_q;
  // the ready stalls every stage of the lanes, so it is kept in copies that
  // synthesis must not merge, to cut the fanout of each
  (* keep *)
  logic    [READY_COPIES-1:0]                 ready_q;
  logic                                       rec_valid;
  logic                                       rec_push;
  logic                                       rec_pop;
  record_t                                    rec_in;
  record_t                                    rec;

  assign rec_in = '{
          tag: tag_i,
          line: line_i,
          page: page_i,
          fps: fps_i,
          write: write_i,
          single: at_most_one(cand_i),
          cand: cand_i,
          dval: dval_i,
          index: index_i,
          best_key: best_key_i,
          best_pos: best_pos_i
      };

  assign ready_o = ready_q;
  assign rec_valid = rec_count_q != '0;
  assign rec_push = push_i && ready_q[0];
  assign rec = rec_q[0];

  always_comb begin
    rec_count_next = rec_count_q;
    if (rec_push && !rec_pop) begin
      rec_count_next = rec_count_q + 1'b1;
    end else if (rec_pop && !rec_push) begin
      rec_count_next = rec_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_count_q <= '0;
      rec_filled_q <= '0;
      ready_q <= '1;
    end else if (clear_i) begin
      rec_count_q <= '0;
      rec_filled_q <= '0;
      ready_q <= '1;
    end else begin
      rec_count_q <= rec_count_next;
      for (int i = 0; i < DEPTH; i++) begin
        rec_filled_q[i] <= {LoadCopies{rec_count_next > RecCountBits'(i)}};
      end
      ready_q <= {READY_COPIES{rec_count_next != RecCountBits'(DEPTH)}};
    end
  end

  // Records shift towards slot 0 so that the outputs come from registers. A
  // slot loads on every pop and while empty, so the pop never selects data,
  // and the last slot ignores the pop because the queue is full then and the
  // slot it leaves is empty.
  for (genvar i = 0; i < DEPTH; i++) begin : g_rec_slot
    if (i + 1 < DEPTH) begin : g_shift
      // the load is kept in copies, one for each part of the record, to cut
      // the fanout of the pop
      (* keep *)
      logic [LoadCopies-1:0] load;

      for (genvar k = 0; k < LoadCopies; k++) begin : g_part
        localparam int unsigned Low = k * LoadPart;
        localparam int unsigned Width = Low + LoadPart <= RecordBits ? LoadPart : RecordBits - Low;

        assign rec_next[i][Low+:Width] =
            rec_filled_q[i+1][k] ? rec_q[i+1][Low+:Width] : rec_in[Low+:Width];
        assign load[k] = rec_pop || !rec_filled_q[i][k];

        always_ff @(posedge clk_i) begin
          if (load[k]) begin
            rec_q[i][Low+:Width] <= rec_next[i][Low+:Width];
          end
        end
      end
    end else begin : g_tail
      assign rec_next[i] = rec_in;

      always_ff @(posedge clk_i) begin
        if (!rec_filled_q[i][0]) begin
          rec_q[i] <= rec_next[i];
        end
      end
    end
  end

  // head record ret and upd
  logic ret_done_q;
  logic upd_done_q;
  logic ret_fire;
  logic upd_fire;
  logic ret_ok;
  logic upd_ok;
  logic fps_pop;

  assign ret_valid_o = rec_valid && !ret_done_q;
  assign ret_o = '{line: rec.line, write: rec.write, dval: rec.dval};
  assign ret_fire = ret_valid_o && ret_ready_i;
  assign upd_valid_o = rec_valid && rec.write && !upd_done_q;
  assign upd_o = '{page: rec.page, key: rec.best_key, pos: rec.best_pos};
  assign upd_fire = upd_valid_o && upd_ready_i;
  assign ret_ok = ret_done_q || ret_fire;
  assign upd_ok = !rec.write || upd_done_q || upd_fire;

  // candidate serializer, pick then output
  logic                 item_valid_q;
  item_t                item_q;
  logic                 out_valid_q;
  item_t                out_q;
  mask_t                remaining_q;
  logic                 last_q;
  mask_t                pick_bit;
  mask_t                pick_rest;
  logic  [LaneBits-1:0] pick_lane;
  logic                 group_pick;
  logic                 group_pop;
  logic                 item_free;
  logic                 item_keep;
  logic                 item_to_out;
  logic                 out_leave;
  logic                 out_free;
  logic                 ser_retire;
  logic                 thresh_hit;

  // the head's unpicked lanes and whether the next pick is its last are kept as
  // registers, so that the pop and the head shift do not wait for the encoder
  always_comb begin
    pick_lane = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (remaining_q[i]) begin
        pick_lane = LaneBits'(i);
      end
    end
    pick_bit  = remaining_q & (mask_t'(1) << pick_lane);
    pick_rest = remaining_q & ~pick_bit;
  end

  // the last item of a page waits for its ret so that retire follows both, and
  // an FPS page waits for the serializer to empty so that pages retire in order
  assign group_pick = rec_valid && !rec.fps && item_free && (!last_q || ret_ok);
  assign group_pop = group_pick && last_q;
  assign fps_pop = rec_valid && rec.fps && ret_ok && upd_ok && !item_valid_q && !out_valid_q;
  assign rec_pop = fps_pop || group_pop;

  // every item moves on to the output stage and a dropped one leaves it
  // without a handshake, so the threshold compare only sets a register
  assign thresh_hit = thresh_i.valid[item_q.tag] && !greater(thresh_i.key[item_q.tag], item_q.key);
  assign item_keep = item_q.real_cand && !discard_i && !thresh_hit;
  assign item_to_out = item_valid_q && out_free;
  assign item_free = !item_valid_q || out_free;

  assign out_leave = out_valid_q && (!out_q.real_cand || cand_ready_i);
  assign out_free = !out_valid_q || out_leave;
  assign ser_retire = out_leave && out_q.last;

  assign cand_valid_o = out_valid_q && out_q.real_cand;
  assign cand_o = '{tag: out_q.tag, key: out_q.key};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_done_q <= 1'b0;
      upd_done_q <= 1'b0;
      remaining_q <= '0;
      last_q <= 1'b1;
      item_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      ret_done_q <= 1'b0;
      upd_done_q <= 1'b0;
      remaining_q <= '0;
      last_q <= 1'b1;
      item_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (rec_pop) begin
        ret_done_q <= 1'b0;
        upd_done_q <= 1'b0;
      end else begin
        if (ret_fire) begin
          ret_done_q <= 1'b1;
        end
        if (upd_fire) begin
          upd_done_q <= 1'b1;
        end
      end

      // the next head's lanes, or those left after a pick
      if (group_pick) begin
        remaining_q <= last_q ? rec_next[0].cand : pick_rest;
        last_q <= last_q ? rec_next[0].single : at_most_one(pick_rest);
      end else if (fps_pop || !rec_valid) begin
        remaining_q <= rec_next[0].cand;
        last_q <= rec_next[0].single;
      end

      if (group_pick) begin
        item_valid_q <= 1'b1;
      end else if (item_to_out) begin
        item_valid_q <= 1'b0;
      end

      if (item_to_out) begin
        out_valid_q <= 1'b1;
      end else if (out_leave) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // the item loads whenever its stage is free, valid or not, which keeps the
  // ret handshake off the lane select
  always_ff @(posedge clk_i) begin
    if (item_free) begin
      item_q.real_cand <= remaining_q != '0;
      item_q.last <= last_q;
      item_q.tag <= rec.tag;
      item_q.key <= '{dval: rec.dval[pick_lane], nindex: rec.index[pick_lane]};
    end
    if (item_to_out) begin
      out_q <= item_q;
      out_q.real_cand <= item_keep;
    end
  end

  // retire register
  logic retire_q;
  tag_t retire_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= 1'b0;
      retire_tag_q <= '0;
    end else if (clear_i) begin
      retire_q <= 1'b0;
    end else begin
      retire_q <= ser_retire || fps_pop;
      if (ser_retire) begin
        retire_tag_q <= out_q.tag;
      end else if (fps_pop) begin
        retire_tag_q <= rec.tag;
      end
    end
  end

  assign retire_valid_o = retire_q;
  assign retire_tag_o = retire_tag_q;
  assign busy_o = rec_count_q != '0 || item_valid_q || out_valid_q || retire_q;

  // at most one bit set, as a tree
  function automatic logic at_most_one(mask_t mask);
    logic [Lanes-1:0] any;
    logic [Lanes-1:0] many;
    any  = mask;
    many = '0;
    for (int width = Lanes / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        many[i] = many[2*i] || many[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]  = any[2*i] || any[2*i+1];
      end
    end
    return !many[0];
  endfunction

  localparam int unsigned ChunkBits = 7;
  localparam int unsigned Chunks = ($bits(key_t) + ChunkBits - 1) / ChunkBits;

  // chunked wide compare
  function automatic logic greater(key_t a, key_t b);
    logic [Chunks*ChunkBits-1:0] wide_a;
    logic [Chunks*ChunkBits-1:0] wide_b;
    logic [Chunks-1:0] chunk_greater;
    logic [Chunks-1:0] chunk_equal;
    logic result;
    wide_a = (Chunks * ChunkBits)'(a);
    wide_b = (Chunks * ChunkBits)'(b);
    for (int k = 0; k < Chunks; k++) begin
      chunk_greater[k] = wide_a[k*ChunkBits+:ChunkBits] > wide_b[k*ChunkBits+:ChunkBits];
      chunk_equal[k]   = wide_a[k*ChunkBits+:ChunkBits] == wide_b[k*ChunkBits+:ChunkBits];
    end
    result = 1'b0;
    for (int k = 0; k < Chunks; k++) begin
      result = chunk_greater[k] || (chunk_equal[k] && result);
    end
    return result;
  endfunction

`ifndef SYNTHESIS
  // verilog_format: off
  a_ret_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_o && !ret_ready_i && !clear_i |=> ret_valid_o && $stable(ret_o));
  a_upd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_o && !upd_ready_i && !clear_i |=> upd_valid_o && $stable(upd_o));
  a_cand_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && !cand_ready_i && !clear_i |=> cand_valid_o && $stable(cand_o));
  a_ret_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_o |-> !$isunknown({ret_o.line, ret_o.write}));
  a_upd_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_o |-> !$isunknown(upd_o));
  a_cand_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o |-> !$isunknown(cand_o));
  a_upd_needs_write: assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_o |-> rec.write && rec.fps);
  a_single_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid |-> rec.single == ($countones(rec.cand) <= 1));
  a_remaining_in_head: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid |-> (remaining_q & ~rec.cand) == '0);
  a_last_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid |-> last_q == ($countones(remaining_q) <= 1));
  a_push_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> ready_q[0]);
  a_ready_copies: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_q == {READY_COPIES{rec_count_q != RecCountBits'(DEPTH)}});
  a_record_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(rec_count_q) <= DEPTH);
  a_one_retire_source: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fps_pop && ser_retire));
  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({push_i, ret_ready_i, upd_ready_i, cand_ready_i, retire_valid_o, busy_o}));
  for (genvar i = 0; i < DEPTH; i++) begin : g_filled_check
    a_filled_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_filled_q[i] == {LoadCopies{rec_count_q > RecCountBits'(i)}});
  end
  // verilog_format: on
`endif

endmodule
