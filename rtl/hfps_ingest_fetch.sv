module hfps_ingest_fetch
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         rd_req_t   = hfps_pkg::rd_req_t,
    parameter  type         rd_rsp_t   = hfps_pkg::rd_rsp_t,
    parameter  int unsigned BUF_BEATS  = 128,
    localparam int unsigned CreditBits = $clog2(BUF_BEATS) + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        discard_i,
    input  logic                        start_i,
    input  logic    [CFG.addr_bits-1:0] addr_i,
    input  logic                        beats_valid_i,
    input  logic    [    CountBits-1:0] beats_i,
    input  logic                        run_i,
    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output rd_req_t                     rd_req_o,
    input  logic                        rd_rsp_valid_i,
    output logic                        rd_rsp_ready_o,
    input  rd_rsp_t                     rd_rsp_i,
    input  logic                        take_i,
    output logic                        beat_valid_o,
    output logic    [CFG.data_bits-1:0] beat_o,
    output logic                        busy_o
);

  localparam int unsigned Addr = CFG.addr_bits;
  localparam int unsigned Data = CFG.data_bits;
  localparam int unsigned Lid = CFG.lid_bits;
  localparam int unsigned BufPtrBits = $clog2(BUF_BEATS);
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BeatBytesLog = 5;
  localparam int unsigned PageLog = 12;
  localparam int unsigned PageBeats = (1 << PageLog) >> BeatBytesLog;
  localparam int unsigned BeatCountBits = CountBits;

  // read requests
  logic [         Addr-1:0] next_addr_q;
  logic [BeatCountBits-1:0] beats_left_q;
  logic [              4:0] burst_q;
  logic                     burst_valid_q;
  logic [              4:0] burst;
  logic [              7:0] to_boundary;
  logic                     req_load;
  logic                     req_fire;
  logic [         Addr-1:0] req_addr_q;
  logic [              3:0] req_len_q;
  logic                     req_valid_q;
  logic [   CreditBits-1:0] credit_q;
  logic [     CreditBits:0] outstanding_q;
  logic [   Addr-1:PageLog] page_next_q;
  logic [        PageLog:0] offset_next;

  // beat buffer
  logic                     beat_take;
  logic [   BufPtrBits-1:0] buf_wr_ptr_q;
  logic [   BufPtrBits-1:0] buf_rd_ptr_q;
  logic [   CreditBits-1:0] buf_count_q;
  logic [   CreditBits-1:0] buf_count;
  logic                     buf_filled;
  logic                     buf_read;
  logic                     buf_read_q;
  logic [   CreditBits-1:0] credit_load;
  logic [   CreditBits-1:0] credit_load_read;
  logic [   CreditBits-1:0] credit_read;
  logic [              1:0] credit_step;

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

  assign req_load = run_i && burst_valid_q && !req_valid_q && (credit_q >= CreditBits'(burst_q));
  assign req_fire = req_valid_q && rd_req_ready_i;

  // a burst ends at most on the next 4 KiB boundary, so only the page offset is added and
  // the page number steps from a copy that is formed while the next burst is sized.
  assign offset_next = (PageLog + 1)'(next_addr_q[PageLog-1:0]) + (PageLog + 1)'({burst_q, 5'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_next_q <= '0;
    end else begin
      page_next_q <= next_addr_q[Addr-1:PageLog] + 1'b1;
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
      if (start_i) begin
        next_addr_q   <= addr_i;
        beats_left_q  <= '0;
        burst_valid_q <= 1'b0;
      end else if (discard_i) begin
        beats_left_q  <= '0;
        burst_valid_q <= 1'b0;
      end else if (beats_valid_i) begin
        beats_left_q <= beats_i;
      end else if (req_load) begin
        next_addr_q <= {
          offset_next[PageLog] ? page_next_q : next_addr_q[Addr-1:PageLog], offset_next[PageLog-1:0]
        };
        beats_left_q <= beats_left_q - BeatCountBits'(burst_q);
        burst_valid_q <= 1'b0;
      end else if (run_i && !burst_valid_q && (beats_left_q != '0)) begin
        burst_q       <= burst;
        burst_valid_q <= 1'b1;
      end

      // a presented request stays until taken, also under discard
      if (req_load && !discard_i) begin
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
  // A beat read returns its credit a cycle late, from the registered read, to keep the record
  // issue and the output queue off the credit. The sums come from registers, and the late
  // request only selects one.
  assign credit_load = credit_q - CreditBits'(burst_q);
  assign credit_load_read = credit_load + 1'b1;
  assign credit_read = credit_q + 1'b1;
  assign credit_step = {req_load, buf_read_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= CreditBits'(BUF_BEATS);
      outstanding_q <= '0;
    end else begin
      if (discard_i || start_i) begin
        credit_q <= CreditBits'(BUF_BEATS);
      end else begin
        unique case (credit_step)
          2'b11:   credit_q <= credit_load_read;
          2'b10:   credit_q <= credit_load;
          2'b01:   credit_q <= credit_read;
          default: credit_q <= credit_q;
        endcase
      end
      outstanding_q <= outstanding_q + (req_fire ? (CreditBits + 1)'(req_len_q) + 1'b1 : '0)
                       - (CreditBits + 1)'(rd_rsp_valid_i);
    end
  end

  // beat buffer
  assign rd_rsp_ready_o = 1'b1;
  assign beat_take = rd_rsp_valid_i && run_i;
  // The count takes each read a cycle late, from the registered read, so that the record issue
  // does not reach its adder. The registered read selects which compare of the count tells that
  // the buffer holds a beat.
  assign buf_count = buf_count_q - CreditBits'(buf_read_q);
  assign buf_filled = buf_read_q ? (buf_count_q > CreditBits'(1)) : (buf_count_q != '0);
  assign buf_read = run_i && buf_filled && take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
      buf_read_q   <= 1'b0;
    end else if (discard_i || start_i) begin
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
      buf_count_q <= buf_count_q + CreditBits'(beat_take) - CreditBits'(buf_read_q);
    end
  end

  hfps_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(Data)
  ) u_beats (
      .clk_i  (clk_i),
      .re_i   (buf_read),
      .raddr_i(buf_rd_ptr_q),
      .rdata_o(beat_o),
      .we_i   (beat_take),
      .waddr_i(buf_wr_ptr_q),
      .wdata_i(rd_rsp_i.data)
  );

  assign beat_valid_o = buf_read_q;
  assign busy_o = req_valid_q || (outstanding_q != '0);

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> buf_count < CreditBits'(BUF_BEATS));
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i |-> 32'(credit_q) + 32'(buf_count) + 32'(outstanding_q) + 32'(buf_read_q)
              + (req_valid_q ? 32'(req_len_q) + 1 : 0) == BUF_BEATS);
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
  a_no_req_under_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    discard_i && !rd_req_valid_o |=> !rd_req_valid_o);
  a_req_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> ({1'b0, rd_req_o.addr[11:BeatBytesLog]} + 8'(rd_req_o.len)) < 8'(PageBeats));
  a_page_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_load |-> page_next_q == next_addr_q[Addr-1:PageLog] + 1'b1);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
