module hfps_ingest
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
    input logic clk_i,
    input logic rst_ni,
    input logic bld_discard_i,
    input logic rbk_discard_i,

    // build context
    input  logic                    cmd_valid_i,
    output logic                    cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // the readback flag is not used
    input  cmd_t                    cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    rd_req_valid_o,
    input  logic                    rd_req_ready_i,
    output rd_req_t                 rd_req_o,
    input  logic                    rd_rsp_valid_i,
    output logic                    rd_rsp_ready_o,
    output logic                    pt_valid_o,
    input  logic                    pt_ready_i,
    output point_t                  pt_o,
    output logic                    done_o,
    output logic    [CountBits-1:0] admitted_o,
    output logic    [CountBits-1:0] crop_o,
    output logic    [CountBits-1:0] nan_o,

    // readback context
    input  logic    rbk_cmd_valid_i,
    output logic    rbk_cmd_ready_o,
    input  cmd_t    rbk_cmd_i,
    output logic    rbk_rd_req_valid_o,
    input  logic    rbk_rd_req_ready_i,
    output rd_req_t rbk_rd_req_o,
    input  logic    rbk_rd_rsp_valid_i,
    output logic    rbk_rd_rsp_ready_o,
    output logic    ctr_valid_o,
    input  logic    ctr_ready_i,
    output point_t  ctr_o,

    // shared read data and status
    input  rd_rsp_t rd_rsp_i,
    output logic    bld_busy_o,
    output logic    rbk_busy_o,
    output logic    busy_o
);

  localparam int unsigned Data = CFG.data_bits;
  localparam int unsigned BufBeats = 128;
  localparam int unsigned BeatCountBits = CountBits;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned PipeCountBits = 4;
  localparam int unsigned Fp32RecordBits = 128;
  localparam int unsigned Int16RecordBits = 64;
  localparam int unsigned BiasBase = 150;

  typedef enum logic {
    StIdle,
    StRun
  } state_e;

  state_e                          state_q;

  // command registers
  logic        [    CountBits-1:0] count_q;
  logic        [    CountBits-1:0] last_record_q;
  logic                            int16_q;
  logic signed [              9:0] bias_q;
  logic signed [             15:0] ox_q;
  logic signed [             15:0] oy_q;
  logic signed [             15:0] oz_q;
  logic                            cmd_fire;
  logic                            cmd_offer;
  logic                            cmd_idle;
  logic                            ready_settling;
  logic                            cmd_ready_q;
  logic                            running;

  // read requests and beat buffer
  logic        [BeatCountBits-1:0] beats_total;
  logic                            started_q;
  logic                            fetch_busy;
  logic                            buf_read_q;
  logic        [         Data-1:0] buf_rdata;
  logic                            beat_free;

  // record split
  logic                            hold_valid_q;
  logic        [         Data-1:0] hold_q;
  logic        [              1:0] slot_q;
  logic                            hold_last;
  logic                            beat_valid;
  logic        [         Data-1:0] beat;
  logic        [              1:0] slot;
  logic                            record_fire;
  logic        [    CountBits-1:0] issued_q;
  logic        [    CountBits-1:0] retired_q;
  logic        [PipeCountBits-1:0] in_pipe_q;
  logic        [ OutCountBits-1:0] out_count;
  logic                            out_room;
  logic                            credit_ok;
  logic                            room_q;
  logic        [   OutCountBits:0] held;
  logic                            record_drop;
  logic                            pt_pop;
  logic        [              2:0] room_step;
  logic        [             31:0] raw_x;
  logic        [             31:0] raw_y;
  logic        [             31:0] raw_z;

  // record register
  logic                            rec_valid_q;
  logic        [             31:0] rec_x_q;
  logic        [             31:0] rec_y_q;
  logic        [             31:0] rec_z_q;

  // index delay line
  localparam int unsigned IndexDelay = 6;
  logic   [  IdxBits-1:0] index_pipe_q[IndexDelay];

  // axis conversion
  logic                   x_valid;
  logic                   y_valid;
  logic                   z_valid;
  logic   [    XBits-1:0] x_coord;
  logic   [    YBits-1:0] y_coord;
  logic   [    ZBits-1:0] z_coord;
  logic                   x_special;
  logic                   y_special;
  logic                   z_special;
  logic                   x_crop;
  logic                   y_crop;
  logic                   z_crop;
  logic                   pipe_flush;
  logic                   is_nan;
  logic                   is_crop;
  logic                   admit;
  point_t                 converted;

  // output stage
  logic                   out_valid;
  logic                   done_q;
  logic                   finish;
  logic   [CountBits-1:0] admitted_q;
  logic   [CountBits-1:0] crop_q;
  logic   [CountBits-1:0] nan_q;

  // The discard leaves the state register idle from its second cycle, so running is taken from
  // the state alone to keep the discard off the credit and beat buffer selects. What runs in the
  // first cycle is cleared by the discard itself, and the request register does not load then.
  assign running = (state_q == StRun);
  assign pipe_flush = bld_discard_i;

  // command handshake
  // The ready is a register, set a cycle after the context falls idle and from the second cycle
  // of a discard. An idle context stays idle until a command is taken, so the register never
  // shows a ready that the state does not allow.
  assign cmd_idle = (state_q == StIdle) && !fetch_busy && !done_q;
  assign cmd_ready_o = cmd_ready_q;
  assign cmd_fire = cmd_valid_i && cmd_ready_o && !bld_discard_i;
  // the clears below give the discard priority, so they can take the offer without it
  assign cmd_offer = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= bld_discard_i || (cmd_idle && !cmd_fire);
    end
  end
  assign beats_total = int16_q ? BeatCountBits'(({2'b0, count_q} + 20'd3) >> 2)
                               : BeatCountBits'(({1'b0, count_q} + 19'd1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      last_record_q <= '1;
      int16_q       <= 1'b0;
      bias_q        <= '0;
      ox_q          <= '0;
      oy_q          <= '0;
      oz_q          <= '0;
    end else if (cmd_fire) begin
      count_q       <= cmd_i.count;
      last_record_q <= cmd_i.count - 1'b1;
      int16_q       <= (cmd_i.format == FmtInt16);
      bias_q        <= 10'(BiasBase) - 10'(cmd_i.scale);
      ox_q          <= cmd_i.ox;
      oy_q          <= cmd_i.oy;
      oz_q          <= cmd_i.oz;
    end
  end

  // done condition
  assign finish = (state_q == StRun) && (retired_q == count_q) && !out_valid && !bld_discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      done_q    <= 1'b0;
      started_q <= 1'b0;
    end else begin
      done_q    <= finish;
      started_q <= cmd_fire;
      if (bld_discard_i) begin
        state_q <= StIdle;
      end else if (cmd_fire) begin
        state_q <= StRun;
      end else if (finish) begin
        state_q <= StIdle;
      end
    end
  end

  assign done_o = done_q;

  // requests and beat buffer
  hfps_ingest_fetch #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .rd_rsp_t (rd_rsp_t),
      .BUF_BEATS(BufBeats)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .discard_i     (bld_discard_i),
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
      .beat_valid_o  (buf_read_q),
      .beat_o        (buf_rdata),
      .busy_o        (fetch_busy)
  );

  // record room
  // The room for one more record is registered from the next count of records held in the
  // conversion pipeline and the output queue. The sum and its compares come from registers, and
  // only the record issue and the two ways out select one, to keep the queue count off the
  // beat buffer and its credit.
  assign held = (OutCountBits + 1)'(in_pipe_q) + (OutCountBits + 1)'(out_count);
  assign record_drop = x_valid && !admit;
  assign pt_pop = out_valid && pt_ready_i;
  assign room_step = {record_fire, record_drop, pt_pop};
  assign credit_ok = room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else if (bld_discard_i || cmd_offer) begin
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

  // beat split
  // The held beat and its slot are selected by the hold register, which a read never meets, so
  // that the wide selects stay off the read register.
  assign beat_valid = hold_valid_q || buf_read_q;
  assign beat = hold_valid_q ? hold_q : buf_rdata;
  assign slot = hold_valid_q ? slot_q : 2'd0;
  assign hold_last = (int16_q ? (slot == 2'd3) : (slot == 2'd1)) || (issued_q == last_record_q);
  assign record_fire = running && beat_valid && credit_ok;
  assign beat_free = !beat_valid || (record_fire && hold_last);

  always_comb begin
    if (int16_q) begin
      raw_x = 32'(beat[Int16RecordBits*slot+:16]);
      raw_y = 32'(beat[Int16RecordBits*slot+16+:16]);
      raw_z = 32'(beat[Int16RecordBits*slot+32+:16]);
    end else begin
      raw_x = beat[Fp32RecordBits*slot[0]+:32];
      raw_y = beat[Fp32RecordBits*slot[0]+32+:32];
      raw_z = beat[Fp32RecordBits*slot[0]+64+:32];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      slot_q       <= '0;
      issued_q     <= '0;
      rec_valid_q  <= 1'b0;
    end else if (bld_discard_i || cmd_offer) begin
      hold_valid_q <= 1'b0;
      slot_q       <= '0;
      issued_q     <= '0;
      rec_valid_q  <= 1'b0;
    end else begin
      rec_valid_q <= record_fire;
      if (buf_read_q) begin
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
      hold_q <= buf_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_fire) begin
      rec_x_q <= raw_x;
      rec_y_q <= raw_y;
      rec_z_q <= raw_z;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_fire) begin
      index_pipe_q[0] <= IdxBits'(issued_q);
    end
    for (int i = 1; i < IndexDelay; i++) begin
      index_pipe_q[i] <= index_pipe_q[i-1];
    end
  end

  // conversion, one pipeline per axis
  hfps_ingest_axis #(
      .WIDTH(XBits)
  ) u_x (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (pipe_flush),
      .valid_i  (rec_valid_q),
      .raw_i    (rec_x_q),
      .int16_i  (int16_q),
      .bias_i   (bias_q),
      .origin_i (ox_q),
      .valid_o  (x_valid),
      .coord_o  (x_coord),
      .special_o(x_special),
      .crop_o   (x_crop)
  );

  hfps_ingest_axis #(
      .WIDTH(YBits)
  ) u_y (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (pipe_flush),
      .valid_i  (rec_valid_q),
      .raw_i    (rec_y_q),
      .int16_i  (int16_q),
      .bias_i   (bias_q),
      .origin_i (oy_q),
      .valid_o  (y_valid),
      .coord_o  (y_coord),
      .special_o(y_special),
      .crop_o   (y_crop)
  );

  hfps_ingest_axis #(
      .WIDTH(ZBits)
  ) u_z (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (pipe_flush),
      .valid_i  (rec_valid_q),
      .raw_i    (rec_z_q),
      .int16_i  (int16_q),
      .bias_i   (bias_q),
      .origin_i (oz_q),
      .valid_o  (z_valid),
      .coord_o  (z_coord),
      .special_o(z_special),
      .crop_o   (z_crop)
  );

  assign is_nan  = x_special || y_special || z_special;
  assign is_crop = !is_nan && (x_crop || y_crop || z_crop);
  assign admit   = x_valid && !is_nan && !is_crop;

  always_comb begin
    converted       = '0;
    converted.index = index_pipe_q[IndexDelay-1];
    converted.pos.x = x_coord;
    converted.pos.y = y_coord;
    converted.pos.z = z_coord;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pipe_q  <= '0;
      retired_q  <= '0;
      admitted_q <= '0;
      crop_q     <= '0;
      nan_q      <= '0;
    end else if (bld_discard_i) begin
      in_pipe_q <= '0;
      retired_q <= '0;
    end else if (cmd_offer) begin
      in_pipe_q  <= '0;
      retired_q  <= '0;
      admitted_q <= '0;
      crop_q     <= '0;
      nan_q      <= '0;
    end else begin
      in_pipe_q <= in_pipe_q + PipeCountBits'(record_fire) - PipeCountBits'(x_valid);
      if (x_valid) begin
        retired_q  <= retired_q + 1'b1;
        admitted_q <= admitted_q + CountBits'(admit);
        crop_q     <= crop_q + CountBits'(is_crop);
        nan_q      <= nan_q + CountBits'(is_nan);
      end
    end
  end

  assign admitted_o = admitted_q;
  assign crop_o = crop_q;
  assign nan_o = nan_q;

  // output queue
  hfps_fifo #(
      .T    (point_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (bld_discard_i),
      .in_valid_i (admit && !bld_discard_i),
      .in_ready_o (out_room),
      .in_data_i  (converted),
      .out_valid_o(out_valid),
      .out_ready_i(pt_ready_i),
      .out_data_o (pt_o),
      .count_o    (out_count)
  );

  assign pt_valid_o = out_valid;
  assign bld_busy_o = (state_q != StIdle) || fetch_busy || done_q || out_valid;

  // readback context
  hfps_ingest_rbk #(
      .CFG     (CFG),
      .cmd_t   (cmd_t),
      .point_t (point_t),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_rbk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .discard_i     (rbk_discard_i),
      .cmd_valid_i   (rbk_cmd_valid_i),
      .cmd_ready_o   (rbk_cmd_ready_o),
      .cmd_i         (rbk_cmd_i),
      .rd_req_valid_o(rbk_rd_req_valid_o),
      .rd_req_ready_i(rbk_rd_req_ready_i),
      .rd_req_o      (rbk_rd_req_o),
      .rd_rsp_valid_i(rbk_rd_rsp_valid_i),
      .rd_rsp_ready_o(rbk_rd_rsp_ready_o),
      .rd_rsp_i      (rd_rsp_i),
      .ctr_valid_o   (ctr_valid_o),
      .ctr_ready_i   (ctr_ready_i),
      .ctr_o         (ctr_o),
      .busy_o        (rbk_busy_o)
  );

  // The clock runs on until both command readies have caught up with an idle context, so a command
  // is taken in the same cycle after every idle stretch, whether the clock stopped or not.
  assign ready_settling = (cmd_idle && !cmd_ready_q) || (!rbk_busy_o && !rbk_cmd_ready_o);
  assign busy_o = bld_busy_o || rbk_busy_o || ready_settling;

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_hold_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_read_q |-> !hold_valid_q);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> out_room);
  a_record_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    room_q == ((OutCountBits + 1)'(in_pipe_q) + (OutCountBits + 1)'(out_count)
               < (OutCountBits + 1)'(OutDepth)));
  a_cmd_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire |-> cmd_idle);
  a_axes_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (x_valid == y_valid) && (x_valid == z_valid));
  a_count_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retired_q <= issued_q);
  a_pt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pt_valid_o && !pt_ready_i && !bld_discard_i |=> pt_valid_o && $stable(
      pt_o
  ));
  a_pt_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pt_valid_o |-> !$isunknown(pt_o));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
  a_rsp_one_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_rsp_valid_i && rbk_rd_rsp_valid_i));
  a_drained_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bld_discard_i && !bld_busy_o |=> !rd_req_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
