module hfps_mport_slot
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  cfg_t        CFG            = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  int unsigned INGEST_LIMIT   = 4,
    localparam int unsigned ClientCodeBits = CFG.id_bits - CFG.lid_bits,
    localparam int unsigned ByteCountBits  = $clog2(CFG.data_bits / 8 + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic smp_active_i,

    // arbitration requests
    input  logic [RdPorts-1:0] rd_req_valid_i,
    input  logic [WrPorts-1:0] wr_req_valid_i,
    output logic [RdPorts-1:0] rd_arb_req_o,
    output logic [WrPorts-1:0] wr_arb_req_o,

    // outstanding bursts
    input  logic [RdPorts-1:0] rd_taken_i,
    input  logic [RdPorts-1:0] rd_done_i,
    input  logic [WrPorts-1:0] wr_taken_i,
    input  logic [WrPorts-1:0] wr_open_i,
    input  logic               bld_err_inflight_i,
    input  logic               smp_err_inflight_i,
    output logic               bld_idle_o,
    output logic               smp_idle_o,

    // counting
    input  logic                                         r_bus_valid_i,
    input  logic [ClientCodeBits-1:0]                    r_bus_client_i,
    input  logic [       WrPorts-1:0][ByteCountBits-1:0] wr_bytes_i,
    output logic                                         rd_beat_bld_o,
    output logic                                         rd_beat_smp_o,
    output logic [ ByteCountBits-1:0]                    wr_bytes_bld_o,
    output logic [ ByteCountBits-1:0]                    wr_bytes_smp_o,
    output logic                                         busy_o
);

  localparam int unsigned RdLimit = CFG.rd_outstanding;
  localparam int unsigned RdCountBits = $clog2(RdLimit + 1);

  localparam logic [RdPorts-1:0] RdBuild = RdPorts'(1) << RdPortIngest;
  localparam logic [RdPorts-1:0] RdSample =
      (RdPorts'(1) << RdPortCache) | (RdPorts'(1) << RdPortReadback);
  localparam logic [WrPorts-1:0] WrBuild = WrPorts'(1) << WrPortBuild;
  localparam logic [WrPorts-1:0] WrSample =
      (WrPorts'(1) << WrPortCache) | (WrPorts'(1) << WrPortOut);

  typedef logic [ClientCodeBits-1:0] client_code_t;

  logic                   smp_active_q;
  logic                   ingest_hold_q;
  logic [RdCountBits-1:0] rd_port_count_q[RdPorts];
  logic [RdCountBits-1:0] ingest_next;
  logic [    RdPorts-1:0] rd_open;
  logic [    RdPorts-1:0] rd_eligible;
  logic [    RdPorts-1:0] rd_sample_req;
  logic [    WrPorts-1:0] wr_sample_req;
  logic                   rd_beat_bld_q;
  logic                   rd_beat_smp_q;

  // read bursts per port, from the request handshake to the last beat delivered
  for (genvar p = 0; p < RdPorts; p++) begin : g_rd_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_port_count_q[p] <= '0;
      end else if (rd_taken_i[p] && !rd_done_i[p]) begin
        rd_port_count_q[p] <= rd_port_count_q[p] + 1'b1;
      end else if (rd_done_i[p] && !rd_taken_i[p]) begin
        rd_port_count_q[p] <= rd_port_count_q[p] - 1'b1;
      end
    end

    assign rd_open[p] = (rd_port_count_q[p] != '0);
  end

  // sample slot first and the ingest cap, decoded from registers to keep the arbiter path short
  assign ingest_next = rd_port_count_q[RdPortIngest]
                     + RdCountBits'(rd_taken_i[RdPortIngest])
                     - RdCountBits'(rd_done_i[RdPortIngest]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_active_q  <= 1'b0;
      ingest_hold_q <= 1'b0;
    end else begin
      smp_active_q  <= smp_active_i;
      ingest_hold_q <= smp_active_i && (ingest_next >= RdCountBits'(INGEST_LIMIT));
    end
  end

  assign rd_eligible = rd_req_valid_i & ~(RdBuild &{RdPorts{ingest_hold_q}});
  assign rd_sample_req = rd_eligible & RdSample;
  assign wr_sample_req = wr_req_valid_i & WrSample;
  assign rd_arb_req_o = (smp_active_q && (rd_sample_req != '0)) ? rd_sample_req : rd_eligible;
  assign wr_arb_req_o = (smp_active_q && (wr_sample_req != '0)) ? wr_sample_req : wr_req_valid_i;

  // idle per slot
  assign bld_idle_o = ((rd_open | rd_req_valid_i) & RdBuild) == '0
                   && ((wr_open_i | wr_req_valid_i) & WrBuild) == '0
                   && !bld_err_inflight_i;
  assign smp_idle_o = ((rd_open | rd_req_valid_i) & RdSample) == '0
                   && ((wr_open_i | wr_req_valid_i) & WrSample) == '0
                   && !smp_err_inflight_i;

  // counting outputs, client 0 in neither
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_bld_q <= 1'b0;
      rd_beat_smp_q <= 1'b0;
    end else begin
      rd_beat_bld_q <= r_bus_valid_i && (r_bus_client_i == client_code_t'(ClientIngest));
      rd_beat_smp_q <= r_bus_valid_i && ((r_bus_client_i == client_code_t'(ClientCacheFill))
                                      || (r_bus_client_i == client_code_t'(ClientReadback)));
    end
  end

  assign rd_beat_bld_o = rd_beat_bld_q;
  assign rd_beat_smp_o = rd_beat_smp_q;
  assign wr_bytes_bld_o = wr_bytes_i[WrPortBuild];
  assign wr_bytes_smp_o = wr_bytes_i[WrPortCache] | wr_bytes_i[WrPortOut];

  // a change of smp_active_i keeps the clock for the cycle that registers it
  assign busy_o = rd_beat_bld_q || rd_beat_smp_q || (rd_open != '0)
               || (smp_active_i != smp_active_q);

`ifndef SYNTHESIS
  // verilog_format: off
  // reset sampled at clock
  /* verilator lint_off SYNCASYNCNET */

  a_ingest_cap :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    smp_active_q && rd_taken_i[RdPortIngest]
      |-> rd_port_count_q[RdPortIngest] < RdCountBits'(INGEST_LIMIT));
  a_rd_sample_first :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    smp_active_q && ((rd_req_valid_i & RdSample) != '0) |-> (rd_taken_i & ~RdSample) == '0);
  a_wr_sample_first :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    smp_active_q && ((wr_req_valid_i & WrSample) != '0) |-> (wr_taken_i & ~WrSample) == '0);
  a_rd_port_done :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    $onehot0(rd_done_i) && ((rd_done_i & ~rd_open & ~rd_taken_i) == '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
