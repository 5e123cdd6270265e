module hfps_ingest_rbk
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type cmd_t = hfps_pkg::ingest_cmd_t,
    parameter type point_t = hfps_pkg::point_t,
    parameter type rd_req_t = hfps_pkg::rd_req_t,
    parameter type rd_rsp_t = hfps_pkg::rd_rsp_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    discard_i,
    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // format, scale and the readback flag are fixed for this context
    input  cmd_t    cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    output logic    rd_rsp_ready_o,
    input  rd_rsp_t rd_rsp_i,
    output logic    ctr_valid_o,
    input  logic    ctr_ready_i,
    output point_t  ctr_o,
    output logic    busy_o
);

  localparam int unsigned Data = CFG.data_bits;
  localparam int unsigned BufBeats = 64;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned PipeCountBits = 2;
  localparam int unsigned RecordBits = 64;
  localparam int unsigned ValueBits = 18;

  typedef enum logic {
    StIdle,
    StRun
  } state_e;

  typedef logic signed [ValueBits-1:0] value_t;

  state_e                          state_q;
  logic                            cmd_fire;
  logic                            cmd_idle;
  logic                            cmd_ready_q;
  logic                            running;
  logic                            finish;
  logic                            started_q;
  logic        [    CountBits-1:0] count_q;
  logic        [    CountBits-1:0] last_record_q;
  logic signed [             15:0] ox_q;
  logic signed [             15:0] oy_q;
  logic signed [             15:0] oz_q;
  logic        [    CountBits-1:0] beats_total;
  logic                            fetch_busy;

  // record split
  logic                            buf_valid;
  logic        [         Data-1:0] buf_beat;
  logic                            hold_valid_q;
  logic        [         Data-1:0] hold_q;
  logic        [              1:0] slot_q;
  logic                            beat_valid;
  logic        [         Data-1:0] beat;
  logic        [              1:0] slot;
  logic                            hold_last;
  logic                            record_fire;
  logic                            beat_free;
  logic        [    CountBits-1:0] issued_q;
  logic        [    CountBits-1:0] retired_q;
  logic        [PipeCountBits-1:0] in_pipe_q;
  logic        [ OutCountBits-1:0] out_count;
  logic                            credit_ok;
  logic                            room_q;
  logic        [   OutCountBits:0] held;
  logic                            record_drop;
  logic                            ctr_pop;
  logic        [              2:0] room_step;

  // record and origin stages
  logic                            rec_valid_q;
  logic signed [             15:0] rec_x_q;
  logic signed [             15:0] rec_y_q;
  logic signed [             15:0] rec_z_q;
  logic        [      IdxBits-1:0] rec_index_q;
  logic                            pos_valid_q;
  value_t                          pos_x_q;
  value_t                          pos_y_q;
  value_t                          pos_z_q;
  logic        [      IdxBits-1:0] pos_index_q;
  logic                            crop;
  logic                            admit;
  point_t                          converted;
  logic                            out_valid;
  logic                            out_room;

  // The discard leaves the state register idle from its second cycle, so running is taken from
  // the state alone to keep the discard off the credit and beat buffer selects. What runs in the
  // first cycle is cleared by the discard itself, and the request register does not load then.
  assign running = (state_q == StRun);

  // command
  // the ready is registered as in the build context
  assign cmd_idle = (state_q == StIdle) && !fetch_busy;
  assign cmd_ready_o = cmd_ready_q;
  assign cmd_fire = cmd_valid_i && cmd_ready_q && !discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= discard_i || (cmd_idle && !cmd_fire);
    end
  end
  assign beats_total = CountBits'(({2'b0, count_q} + 20'd3) >> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      last_record_q <= '1;
      ox_q          <= '0;
      oy_q          <= '0;
      oz_q          <= '0;
    end else if (cmd_fire) begin
      count_q       <= cmd_i.count;
      last_record_q <= cmd_i.count - 1'b1;
      ox_q          <= cmd_i.ox;
      oy_q          <= cmd_i.oy;
      oz_q          <= cmd_i.oz;
    end
  end

  assign finish = (state_q == StRun) && (retired_q == count_q) && !out_valid && !discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      started_q <= 1'b0;
    end else begin
      started_q <= cmd_fire;
      if (discard_i) begin
        state_q <= StIdle;
      end else if (cmd_fire) begin
        state_q <= StRun;
      end else if (finish) begin
        state_q <= StIdle;
      end
    end
  end

  // requests and beat buffer
  hfps_ingest_fetch #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .rd_rsp_t (rd_rsp_t),
      .BUF_BEATS(BufBeats)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .discard_i     (discard_i),
      .start_i       (cmd_fire),
      .addr_i        (cmd_i.addr),
      .beats_valid_i (started_q),
      .beats_i       (beats_total),
      .run_i         (running),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_i      (rd_rsp_i),
      .take_i        (beat_free),
      .beat_valid_o  (buf_valid),
      .beat_o        (buf_beat),
      .busy_o        (fetch_busy)
  );

  // record room, registered as in the build context
  assign held = (OutCountBits + 1)'(in_pipe_q) + (OutCountBits + 1)'(out_count);
  assign record_drop = pos_valid_q && crop;
  assign ctr_pop = out_valid && ctr_ready_i;
  assign room_step = {record_fire, record_drop, ctr_pop};
  assign credit_ok = room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else if (discard_i || cmd_fire) begin
      room_q <= 1'b1;
    end else begin
      unique case (room_step)
        3'b100: room_q <= held < (OutCountBits + 1)'(OutDepth - 1);
        3'b000, 3'b110, 3'b101: room_q <= held < (OutCountBits + 1)'(OutDepth);
        3'b010, 3'b001, 3'b111: room_q <= held < (OutCountBits + 1)'(OutDepth + 1);
        default: room_q <= held < (OutCountBits + 1)'(OutDepth + 2);
      endcase
    end
  end

  // record split, four int16 records a beat
  assign beat_valid = hold_valid_q || buf_valid;
  assign beat = hold_valid_q ? hold_q : buf_beat;
  assign slot = hold_valid_q ? slot_q : 2'd0;
  assign hold_last = (slot == 2'd3) || (issued_q == last_record_q);
  assign record_fire = running && beat_valid && credit_ok;
  assign beat_free = !beat_valid || (record_fire && hold_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      slot_q       <= '0;
      issued_q     <= '0;
      rec_valid_q  <= 1'b0;
      pos_valid_q  <= 1'b0;
    end else if (discard_i || cmd_fire) begin
      hold_valid_q <= 1'b0;
      slot_q       <= '0;
      issued_q     <= '0;
      rec_valid_q  <= 1'b0;
      pos_valid_q  <= 1'b0;
    end else begin
      rec_valid_q <= record_fire;
      pos_valid_q <= rec_valid_q;
      if (buf_valid) begin
        hold_valid_q <= !(record_fire && hold_last);
        slot_q       <= record_fire ? 2'd1 : 2'd0;
      end else if (record_fire) begin
        slot_q <= slot_q + 1'b1;
        if (hold_last) begin
          hold_valid_q <= 1'b0;
        end
      end
      if (record_fire) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_valid_q) begin
      hold_q <= buf_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_fire) begin
      rec_x_q     <= beat[RecordBits*slot+:16];
      rec_y_q     <= beat[RecordBits*slot+16+:16];
      rec_z_q     <= beat[RecordBits*slot+32+:16];
      rec_index_q <= IdxBits'(issued_q);
    end
  end

  // origin
  always_ff @(posedge clk_i) begin
    if (rec_valid_q) begin
      pos_x_q     <= value_t'(rec_x_q) - value_t'(ox_q);
      pos_y_q     <= value_t'(rec_y_q) - value_t'(oy_q);
      pos_z_q     <= value_t'(rec_z_q) - value_t'(oz_q);
      pos_index_q <= rec_index_q;
    end
  end

  assign crop = (pos_x_q[ValueBits-1:XBits] != '0) || (pos_y_q[ValueBits-1:YBits] != '0)
             || (pos_z_q[ValueBits-1:ZBits] != '0);
  assign admit = pos_valid_q && !crop;

  always_comb begin
    converted       = '0;
    converted.index = pos_index_q;
    converted.pos.x = pos_x_q[XBits-1:0];
    converted.pos.y = pos_y_q[YBits-1:0];
    converted.pos.z = pos_z_q[ZBits-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pipe_q <= '0;
      retired_q <= '0;
    end else if (discard_i || cmd_fire) begin
      in_pipe_q <= '0;
      retired_q <= '0;
    end else begin
      in_pipe_q <= in_pipe_q + PipeCountBits'(record_fire) - PipeCountBits'(pos_valid_q);
      if (pos_valid_q) begin
        retired_q <= retired_q + 1'b1;
      end
    end
  end

  // output queue
  hfps_fifo #(
      .T    (point_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (discard_i),
      .in_valid_i (admit && !discard_i),
      .in_ready_o (out_room),
      .in_data_i  (converted),
      .out_valid_o(out_valid),
      .out_ready_i(ctr_ready_i),
      .out_data_o (ctr_o),
      .count_o    (out_count)
  );

  assign ctr_valid_o = out_valid;
  assign busy_o = (state_q != StIdle) || fetch_busy || out_valid;

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_cmd_int16 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_fire |-> (cmd_i.format == FmtInt16) && (cmd_i.scale == '0));
  a_cmd_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire |-> cmd_idle);
  a_hold_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid |-> !hold_valid_q);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> out_room);
  a_record_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    room_q == ((OutCountBits + 1)'(in_pipe_q) + (OutCountBits + 1)'(out_count)
               < (OutCountBits + 1)'(OutDepth)));
  a_count_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retired_q <= issued_q);
  a_ctr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctr_valid_o && !ctr_ready_i && !discard_i |=> ctr_valid_o && $stable(
      ctr_o
  ));
  a_ctr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctr_valid_o |-> !$isunknown(ctr_o));
  a_drained_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_i && !busy_o |=> !rd_req_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
