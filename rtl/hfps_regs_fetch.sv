module hfps_regs_fetch
  import hfps_pkg::*;
#(
    // shadows the package default
    /* verilator lint_off VARHIDDEN */
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type job_t = hfps_pkg::job_t,
    parameter type rd_req_t = hfps_pkg::rd_req_t,
    parameter type rd_rsp_t = hfps_pkg::rd_rsp_t,
    parameter logic [CFG.lid_bits-1:0] LOCAL_ID = '0
) (
    input logic clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     start_i,
    input logic [CFG.addr_bits-1:0] addr_i,
    input logic                     smp_busy_i,

    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    // checked by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done_o,
    output logic error_o,
    output logic port_busy_o,
    output logic busy_o,

    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o
);

  localparam int unsigned BusAddrBits = CFG.addr_bits;
  localparam int unsigned BeatBits = CFG.data_bits;
  localparam int unsigned SplitSumBits = AxisSplitBits + 2;
  localparam int unsigned PageAlignBits = 4;
  localparam int unsigned AddrShift = 8;
  localparam logic signed [15:0] OzMax = 16'sd30720;
  localparam logic [AxisSplitBits-1:0] SplitMax = AxisSplitBits'(8);

  typedef enum logic [2:0] {
    FetchIdle,
    FetchRequest,
    FetchLow,
    FetchHigh,
    FetchDecode,
    FetchCheck,
    FetchOffer
  } fetch_state_e;

  fetch_state_e                   state_q;
  logic                           error_q;
  logic         [BusAddrBits-1:0] addr_q;
  logic         [   BeatBits-1:0] beat_low_q;
  logic         [   BeatBits-1:0] beat_high_q;
  // reserved fields ignored
  /* verilator lint_off UNUSEDSIGNAL */
  desc_mem_t                      desc;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t                           job_q;
  job_t                           job_d;
  logic                           beat_error;
  logic                           take_high;
  logic                           check_done;
  logic                           check_overlap;
  logic                           check_range_error;
  logic                           job_take;

  // descriptor assembly
  assign desc = desc_mem_t'({beat_high_q, beat_low_q});
  assign beat_error = rd_rsp_valid_i && rd_rsp_i.resp[1];
  assign take_high = (state_q == FetchHigh) && rd_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FetchIdle;
      error_q <= 1'b0;
    end else begin
      case (state_q)
        FetchIdle: begin
          if (start_i) begin
            state_q <= FetchRequest;
            error_q <= 1'b0;
          end
        end
        FetchRequest: begin
          if (rd_req_ready_i) begin
            state_q <= FetchLow;
          end
        end
        FetchLow: begin
          if (rd_rsp_valid_i) begin
            state_q <= FetchHigh;
            error_q <= beat_error;
          end
        end
        FetchHigh: begin
          if (rd_rsp_valid_i) begin
            state_q <= FetchDecode;
            error_q <= error_q || beat_error;
          end
        end
        FetchDecode: begin
          state_q <= FetchCheck;
        end
        FetchCheck: begin
          if (check_done) begin
            state_q <= FetchOffer;
          end
        end
        FetchOffer: begin
          if (job_ready_i) begin
            state_q <= FetchIdle;
          end
        end
        default: begin
          state_q <= FetchIdle;
        end
      endcase
    end
  end

  // The address and the beats are taken in every cycle of their state, and the last value
  // taken is the one used, so neither the start nor the response valid reaches the wide
  // enables.
  always_ff @(posedge clk_i) begin
    if (state_q == FetchIdle) begin
      addr_q <= addr_i;
    end
    if (state_q == FetchLow) begin
      beat_low_q <= rd_rsp_i.data;
    end
    if (state_q == FetchHigh) begin
      beat_high_q <= rd_rsp_i.data;
    end
  end

  assign rd_req_valid_o = (state_q == FetchRequest);
  always_comb begin
    rd_req_o = '0;
    rd_req_o.addr = addr_q;
    rd_req_o.len = LenBits'(1);
    rd_req_o.id = LOCAL_ID;
  end

  // read completion
  assign done_o  = take_high;
  assign error_o = take_high && (error_q || beat_error);

  // range checks
  logic                    mode_ok;
  logic                    split_ok;
  logic [SplitSumBits-1:0] split_sum;
  logic                    n_ok;
  logic                    m_ok;
  logic                    start_ok;
  logic                    k_ok;
  logic                    origin_ok;
  logic                    align_ok;
  logic                    desc_ok;

  function automatic logic axis_ok(logic [AxisSplitBits-1:0] bits);
    return (bits != '0) && (bits <= SplitMax);
  endfunction

  function automatic logic [BusAddrBits-1:0] byte_addr(logic [31:0] field);
    return {field, AddrShift'(0)};
  endfunction

  assign split_sum = SplitSumBits'(desc.sx) + SplitSumBits'(desc.sy) + SplitSumBits'(desc.sz);
  assign mode_ok = (desc.mode == ModeFps) || (desc.mode == ModeBall) || (desc.mode == ModeKnn);
  assign split_ok = axis_ok(
      desc.sx
  ) && axis_ok(
      desc.sy
  ) && axis_ok(
      desc.sz
  ) && (split_sum == SplitSumBits'(CFG.cube_bits));
  assign n_ok = (desc.n != '0) && (32'(desc.n) <= CFG.max_points);
  assign m_ok = (desc.m != '0) && (desc.m <= desc.n);
  assign start_ok = ({1'b0, desc.start} < desc.n);
  assign k_ok = (desc.mode == ModeFps) || ((desc.k != '0) && (32'(desc.k) <= CFG.k_max));
  assign origin_ok = (desc.ox[15] || desc.ox == '0) && (desc.oy[15] || desc.oy == '0) && ($signed(
      desc.oz
  ) <= OzMax);
  assign align_ok = (desc.page_coord_base[PageAlignBits-1:0] == '0)
                 && (desc.page_dist_base[PageAlignBits-1:0] == '0);
  assign desc_ok = mode_ok && split_ok && n_ok && m_ok && start_ok && k_ok && origin_ok && align_ok;

  // descriptor decode
  always_comb begin
    job_d = '0;
    job_d.mode = mode_e'(desc.mode);
    job_d.format = fmt_e'(desc.format);
    job_d.split.sx = desc.sx;
    job_d.split.sy = desc.sy;
    job_d.split.sz = desc.sz;
    job_d.scale = desc.scale;
    job_d.n = desc.n;
    job_d.m = desc.m;
    job_d.start = desc.start;
    job_d.k = desc.k;
    job_d.radius_sq = desc.radius_sq;
    job_d.ox = desc.ox;
    job_d.oy = desc.oy;
    job_d.oz = desc.oz;
    job_d.tag = desc.tag;
    job_d.input_addr = byte_addr(desc.input_base);
    job_d.page_coord_addr = byte_addr(desc.page_coord_base);
    job_d.page_dist_addr = byte_addr(desc.page_dist_base);
    job_d.sample_addr = byte_addr(desc.sample_base);
    job_d.coord_out_addr = byte_addr(desc.coord_out_base);
    job_d.group_addr = byte_addr(desc.group_base);
    job_d.status = desc_ok ? StatusOk : StatusDescError;

    if (error_q) begin
      job_d = '0;
      job_d.status = StatusBusError;
    end
  end

  // region rule, for a job that passed its field checks
  assign job_take = job_valid_o && job_ready_i;

  hfps_regs_region #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_region (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (state_q == FetchDecode),
      .job_i        (job_q),
      .done_o       (check_done),
      .overlap_o    (check_overlap),
      .range_error_o(check_range_error),
      .hold_i       (job_take && job_q.status == StatusOk),
      .release_i    (job_take && job_q.status != StatusOk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (state_q == FetchDecode) begin
      job_q <= job_d;
    end else if (check_done && job_q.status == StatusOk) begin
      if (check_range_error) begin
        job_q.status <= StatusDescError;
      end else begin
        job_q.serial <= check_overlap && smp_busy_i;
      end
    end
  end

  assign job_valid_o = (state_q == FetchOffer);
  assign job_o = job_q;
  assign port_busy_o = (state_q == FetchRequest) || (state_q == FetchLow) || (state_q == FetchHigh);
  assign busy_o = (state_q != FetchIdle);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FetchIdle);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> (state_q == FetchLow || state_q == FetchHigh) && rd_rsp_i.id == LOCAL_ID);
  a_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> rd_rsp_i.last == (state_q == FetchHigh));
  a_desc_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> rd_req_o.addr[5:0] == '0);
`endif

endmodule
