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
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    discard_i,
    input  logic                    cmd_valid_i,
    output logic                    cmd_ready_o,
    input  cmd_t                    cmd_i,
    output logic                    rd_req_valid_o,
    input  logic                    rd_req_ready_i,
    output rd_req_t                 rd_req_o,
    input  logic                    rd_rsp_valid_i,
    output logic                    rd_rsp_ready_o,
    input  rd_rsp_t                 rd_rsp_i,
    output logic                    pt_valid_o,
    input  logic                    pt_ready_i,
    output point_t                  pt_o,
    output logic                    ctr_valid_o,
    input  logic                    ctr_ready_i,
    output point_t                  ctr_o,
    output logic                    done_o,
    output logic    [CountBits-1:0] admitted_o,
    output logic    [CountBits-1:0] crop_o,
    output logic    [CountBits-1:0] nan_o,
    output logic                    busy_o
);

  localparam int unsigned Addr = CFG.addr_bits;
  localparam int unsigned Data = CFG.data_bits;
  localparam int unsigned Lid = CFG.lid_bits;
  localparam int unsigned BufBeats = 128;
  localparam int unsigned BufPtrBits = $clog2(BufBeats);
  localparam int unsigned CreditBits = BufPtrBits + 1;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BeatBytesLog = 5;
  localparam int unsigned PageLog = 12;
  localparam int unsigned PageBeats = (1 << PageLog) >> BeatBytesLog;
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
  logic                            int16_q;
  logic signed [              9:0] bias_q;
  logic signed [             15:0] ox_q;
  logic signed [             15:0] oy_q;
  logic signed [             15:0] oz_q;
  logic                            readback_q;
  logic                            cmd_fire;
  logic                            running;

  // read requests
  logic        [         Addr-1:0] next_addr_q;
  logic        [BeatCountBits-1:0] beats_left_q;
  logic        [              4:0] burst_q;
  logic                            burst_valid_q;
  logic        [              4:0] burst;
  logic        [              7:0] to_boundary;
  logic                            req_load;
  logic                            req_fire;
  logic        [         Addr-1:0] req_addr_q;
  logic        [              3:0] req_len_q;
  logic                            req_valid_q;
  logic        [   CreditBits-1:0] credit_q;
  logic        [     CreditBits:0] outstanding_q;
  logic        [BeatCountBits-1:0] beats_total;
  logic                            started_q;
  logic        [   Addr-1:PageLog] page_next_q;
  logic        [        PageLog:0] offset_next;

  // beat buffer
  logic                            beat_take;
  logic        [   BufPtrBits-1:0] buf_wr_ptr_q;
  logic        [   BufPtrBits-1:0] buf_rd_ptr_q;
  logic        [   CreditBits-1:0] buf_count_q;
  logic                            buf_read;
  logic                            buf_read_q;
  logic        [         Data-1:0] buf_rdata;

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
  logic                   out_ready;
  point_t                 out_point;
  logic                   done_q;
  logic                   finish;
  logic   [CountBits-1:0] admitted_q;
  logic   [CountBits-1:0] crop_q;
  logic   [CountBits-1:0] nan_q;

  assign running = (state_q == StRun) && !discard_i;
  assign pipe_flush = discard_i;

  // command handshake
  assign cmd_ready_o = discard_i || ((state_q == StIdle) && !req_valid_q && (outstanding_q == '0)
                                     && !done_q);
  assign cmd_fire = cmd_valid_i && cmd_ready_o && !discard_i;
  assign beats_total = int16_q ? BeatCountBits'(({2'b0, count_q} + 20'd3) >> 2)
                               : BeatCountBits'(({1'b0, count_q} + 19'd1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      int16_q    <= 1'b0;
      bias_q     <= '0;
      ox_q       <= '0;
      oy_q       <= '0;
      oz_q       <= '0;
      readback_q <= 1'b0;
    end else if (cmd_fire) begin
      count_q    <= cmd_i.count;
      int16_q    <= (cmd_i.format == FmtInt16);
      bias_q     <= 10'(BiasBase) - 10'(cmd_i.scale);
      ox_q       <= cmd_i.ox;
      oy_q       <= cmd_i.oy;
      oz_q       <= cmd_i.oz;
      readback_q <= cmd_i.readback;
    end
  end

  // done condition
  assign finish = (state_q == StRun) && (retired_q == count_q) && !out_valid && !discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q  <= 1'b0;
    end else begin
      done_q <= finish;
      if (discard_i) begin
        state_q <= StIdle;
      end else if (cmd_fire) begin
        state_q <= StRun;
      end else if (finish) begin
        state_q <= StIdle;
      end
    end
  end

  assign done_o = done_q;

  // burst size
  assign to_boundary = 8'(PageBeats) - {1'b0, next_addr_q[11:BeatBytesLog]};

  always_comb begin
    burst = 5'(BurstBeats);
    if (beats_left_q < BeatCountBits'(BurstBeats)) begin
      burst = 5'(beats_left_q);
    end
    if ({3'b0, burst} > to_boundary) begin
      burst = to_boundary[4:0];
    end
  end

  assign req_load = running && burst_valid_q && !req_valid_q && (credit_q >= CreditBits'(burst_q));
  assign req_fire = req_valid_q && rd_req_ready_i;

  // a burst ends at most on the next 4 KiB boundary, so only the page offset is added and
  // the page number steps from a copy that is formed while the next burst is sized.
  assign offset_next = (PageLog + 1)'(next_addr_q[PageLog-1:0]) + (PageLog + 1)'({burst_q, 5'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_next_q <= '0;
      started_q   <= 1'b0;
    end else begin
      page_next_q <= next_addr_q[Addr-1:PageLog] + 1'b1;
      started_q   <= cmd_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_addr_q   <= '0;
      beats_left_q  <= '0;
      burst_q       <= '0;
      burst_valid_q <= 1'b0;
      req_valid_q   <= 1'b0;
      req_addr_q    <= '0;
      req_len_q     <= '0;
    end else begin
      if (cmd_fire) begin
        next_addr_q   <= cmd_i.addr;
        beats_left_q  <= '0;
        burst_valid_q <= 1'b0;
      end else if (discard_i) begin
        beats_left_q  <= '0;
        burst_valid_q <= 1'b0;
      end else if (started_q) begin
        beats_left_q <= beats_total;
      end else if (req_load) begin
        next_addr_q <= {
          offset_next[PageLog] ? page_next_q : next_addr_q[Addr-1:PageLog], offset_next[PageLog-1:0]
        };
        beats_left_q <= beats_left_q - BeatCountBits'(burst_q);
        burst_valid_q <= 1'b0;
      end else if (running && !burst_valid_q && (beats_left_q != '0)) begin
        burst_q       <= burst;
        burst_valid_q <= 1'b1;
      end

      // a presented request stays until taken, also under discard
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= next_addr_q;
        req_len_q   <= 4'(burst_q - 5'd1);
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.addr = req_addr_q;
    rd_req_o.len  = req_len_q;
    rd_req_o.id   = Lid'(0);
  end

  // beat credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= CreditBits'(BufBeats);
      outstanding_q <= '0;
    end else begin
      if (discard_i || cmd_fire) begin
        credit_q <= CreditBits'(BufBeats);
      end else begin
        credit_q <= credit_q - (req_load ? CreditBits'(burst_q) : '0) + CreditBits'(buf_read);
      end
      outstanding_q <= outstanding_q + (req_fire ? (CreditBits + 1)'(req_len_q) + 1'b1 : '0)
                       - (CreditBits + 1)'(rd_rsp_valid_i);
    end
  end

  // beat buffer
  assign rd_rsp_ready_o = 1'b1;
  assign beat_take = rd_rsp_valid_i && running;
  assign buf_read = running && (buf_count_q != '0) && (!beat_valid || (record_fire && hold_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
      buf_read_q   <= 1'b0;
    end else if (discard_i || cmd_fire) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
      buf_read_q   <= 1'b0;
    end else begin
      buf_read_q <= buf_read;
      if (beat_take) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + 1'b1;
      end
      if (buf_read) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + 1'b1;
      end
      buf_count_q <= buf_count_q + CreditBits'(beat_take) - CreditBits'(buf_read);
    end
  end

  hfps_ram_1r1w #(
      .DEPTH(BufBeats),
      .WIDTH(Data)
  ) u_beats (
      .clk_i  (clk_i),
      .re_i   (buf_read),
      .raddr_i(buf_rd_ptr_q),
      .rdata_o(buf_rdata),
      .we_i   (beat_take),
      .waddr_i(buf_wr_ptr_q),
      .wdata_i(rd_rsp_i.data)
  );

  // record split
  assign credit_ok = (in_pipe_q + out_count) < OutCountBits'(OutDepth);
  // beat split
  assign beat_valid = hold_valid_q || buf_read_q;
  assign beat = buf_read_q ? buf_rdata : hold_q;
  assign slot = buf_read_q ? 2'd0 : slot_q;
  assign hold_last = (int16_q ? (slot == 2'd3) : (slot == 2'd1)) || (issued_q == count_q - 1'b1);
  assign record_fire = running && beat_valid && credit_ok;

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
    end else if (discard_i || cmd_fire) begin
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
    if (buf_read_q) begin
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
    end else if (cmd_fire) begin
      in_pipe_q  <= '0;
      retired_q  <= '0;
      admitted_q <= '0;
      crop_q     <= '0;
      nan_q      <= '0;
    end else if (discard_i) begin
      in_pipe_q <= '0;
      retired_q <= '0;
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
      .flush_i    (discard_i),
      .in_valid_i (admit && !discard_i),
      .in_ready_o (out_room),
      .in_data_i  (converted),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_point),
      .count_o    (out_count)
  );

  assign out_ready = readback_q ? ctr_ready_i : pt_ready_i;
  assign pt_valid_o = out_valid && !readback_q;
  assign ctr_valid_o = out_valid && readback_q;
  assign pt_o = out_point;
  assign ctr_o = out_point;

  assign busy_o = (state_q != StIdle) || req_valid_q || (outstanding_q != '0) || done_q || out_valid;

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> buf_count_q < CreditBits'(BufBeats));
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> !$isunknown(rd_rsp_i));
  a_rsp_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> rd_rsp_i.id == Lid'(0));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> outstanding_q != '0);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_req_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> ({1'b0, rd_req_o.addr[11:BeatBytesLog]} + 8'(rd_req_o.len)) < 8'(PageBeats));
  a_hold_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_read_q |-> !hold_valid_q);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> out_room);
  a_axes_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (x_valid == y_valid) && (x_valid == z_valid));
  a_count_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retired_q <= issued_q);
  a_pt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pt_valid_o && !pt_ready_i && !discard_i |=> pt_valid_o && $stable(
      pt_o
  ));
  a_ctr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctr_valid_o && !ctr_ready_i && !discard_i |=> ctr_valid_o && $stable(
      ctr_o
  ));
  a_pt_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pt_valid_o |-> !$isunknown(pt_o));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
  a_page_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_load |-> page_next_q == next_addr_q[Addr-1:PageLog] + 1'b1);
  a_drained_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_i && !busy_o |=> !rd_req_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
