module hfps_regs_dbg
  import hfps_pkg::*;
#(
    // shadows the package default
    /* verilator lint_off VARHIDDEN */
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type rd_req_t = hfps_pkg::rd_req_t,
    parameter type rd_rsp_t = hfps_pkg::rd_rsp_t,
    parameter type dbg_req_t = hfps_pkg::dbg_req_t,
    parameter logic [CFG.lid_bits-1:0] LOCAL_ID = '0,
    localparam int unsigned AddrFieldBits = 20
) (
    input logic clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     start_i,
    input logic [              3:0] select_i,
    input logic [AddrFieldBits-1:0] addr_i,
    input logic                     refuse_i,
    input logic [CFG.addr_bits-1:0] dist_base_i,

    // unit tables
    output logic      dbg_req_valid_o,
    output dbg_req_t  dbg_req_o,
    input  logic      dbg_build_valid_i,
    input  dbg_data_t dbg_build_data_i,
    input  logic      dbg_max_valid_i,
    input  dbg_data_t dbg_max_data_i,

    // distance record reads
    input  logic    port_free_i,
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    // checked by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      busy_o,
    output logic      done_o,
    output logic      refused_o,
    output logic      bus_error_o,
    output dbg_data_t data_o
);

  localparam int unsigned BusAddrBits = CFG.addr_bits;
  localparam int unsigned WordSelBits = 3;
  localparam int unsigned WordBits = 32;
  localparam int unsigned BeatShift = 5;
  localparam int unsigned OffsetBits = AddrFieldBits - WordSelBits;
  localparam int unsigned OffsetTop = BeatShift + OffsetBits;

  typedef enum logic [1:0] {
    DbgIdle,
    DbgUnit,
    DbgPortRequest,
    DbgPortData
  } dbg_state_e;

  dbg_state_e                           state_q;
  dbg_req_t                             req_q;
  logic                                 req_valid_q;
  logic                                 from_max_q;
  logic                                 done_q;
  logic                                 refused_q;
  logic                                 bus_error_q;
  dbg_data_t                            data_q;
  logic       [        BusAddrBits-1:0] dist_base_q;
  logic       [BusAddrBits-1:OffsetTop] dist_upper_next_q;
  logic       [           OffsetBits:0] offset_sum;
  logic       [        BusAddrBits-1:0] rd_addr_q;
  logic       [        WordSelBits-1:0] word_q;
  logic                                 answer;
  dbg_data_t                            answer_data;
  logic       [           WordBits-1:0] word_data;

  assign answer = from_max_q ? dbg_max_valid_i : dbg_build_valid_i;
  assign answer_data = from_max_q ? dbg_max_data_i : dbg_build_data_i;
  assign word_data = rd_rsp_i.data[WordBits*word_q+:WordBits];

  // The base is registered before the add, to keep the input budget off the address sum, and
  // its upper bits are also registered once incremented, for the carry of the offset to select.
  // The sequencer changes the base only together with a rising smp_busy, which refuses a read in
  // that cycle, so every served read still takes the base of its own start cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_base_q       <= '0;
      dist_upper_next_q <= '0;
    end else begin
      dist_base_q       <= dist_base_i;
      dist_upper_next_q <= dist_base_i[BusAddrBits-1:OffsetTop] + 1'b1;
    end
  end

  // slot s of page p is word s mod 8 of beat 2p + s / 8
  assign offset_sum = (OffsetBits + 1)'(dist_base_q[OffsetTop-1:BeatShift])
                    + (OffsetBits + 1)'(addr_i[AddrFieldBits-1:WordSelBits]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= DbgIdle;
      req_q       <= '0;
      req_valid_q <= 1'b0;
      from_max_q  <= 1'b0;
      done_q      <= 1'b0;
      refused_q   <= 1'b0;
      bus_error_q <= 1'b0;
      data_q      <= '0;
      rd_addr_q   <= '0;
      word_q      <= '0;
    end else begin
      req_valid_q <= 1'b0;
      case (state_q)
        DbgIdle: begin
          if (start_i) begin
            done_q <= 1'b0;
            refused_q <= 1'b0;
            bus_error_q <= 1'b0;
            req_q.table_sel <= dbg_table_e'(select_i);
            req_q.addr <= addr_i;
            from_max_q <= (select_i >= DbgLevel0);

            rd_addr_q <= {
              offset_sum[OffsetBits] ? dist_upper_next_q : dist_base_q[BusAddrBits-1:OffsetTop],
              offset_sum[OffsetBits-1:0],
              dist_base_q[BeatShift-1:0]
            };
            word_q <= addr_i[WordSelBits-1:0];

            if (refuse_i) begin
              refused_q <= 1'b1;
            end else if (select_i == DbgPageDist) begin
              state_q <= DbgPortRequest;
            end else if (select_i > DbgPageDist) begin
              // unknown table reads zero
              done_q <= 1'b1;
              data_q <= '0;
            end else begin
              req_valid_q <= 1'b1;
              state_q     <= DbgUnit;
            end
          end
        end
        DbgUnit: begin
          if (answer) begin
            data_q  <= answer_data;
            done_q  <= 1'b1;
            state_q <= DbgIdle;
          end
        end
        DbgPortRequest: begin
          if (rd_req_valid_o && rd_req_ready_i) begin
            state_q <= DbgPortData;
          end
        end
        DbgPortData: begin
          if (rd_rsp_valid_i) begin
            if (rd_rsp_i.resp[1]) begin
              bus_error_q <= 1'b1;
            end else begin
              data_q <= dbg_data_t'(word_data);
              done_q <= 1'b1;
            end
            state_q <= DbgIdle;
          end
        end
        default: begin
          state_q <= DbgIdle;
        end
      endcase
    end
  end

  assign dbg_req_valid_o = req_valid_q;
  assign dbg_req_o = req_q;

  assign rd_req_valid_o = (state_q == DbgPortRequest) && port_free_i;
  always_comb begin
    rd_req_o = '0;
    rd_req_o.addr = rd_addr_q;
    rd_req_o.len = '0;
    rd_req_o.id = LOCAL_ID;
  end

  assign busy_o = (state_q != DbgIdle);
  assign done_o = done_q;
  assign refused_o = refused_q;
  assign bus_error_o = bus_error_q;
  assign data_o = data_q;

`ifndef SYNTHESIS
  a_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_req_valid_o |=> !dbg_req_valid_o);
  a_no_stray_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dbg_build_valid_i || dbg_max_valid_i) |-> state_q == DbgUnit);
  a_no_stray_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> state_q == DbgPortData && rd_rsp_i.id == LOCAL_ID && rd_rsp_i.last);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_base_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && !refuse_i && select_i == DbgPageDist |-> dist_base_q == dist_base_i
      && dist_upper_next_q == dist_base_i[BusAddrBits-1:OffsetTop] + 1'b1);
  a_dist_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && !refuse_i && select_i == DbgPageDist |=> rd_addr_q == $past(dist_base_i)
      + BusAddrBits'({$past(addr_i[AddrFieldBits-1:WordSelBits]), BeatShift'(0)}));
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {busy_o, done_o, refused_o, bus_error_o}
  ));
`endif

endmodule
