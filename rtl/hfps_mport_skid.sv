module hfps_mport_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  logic spare_free_q;
  T     out_q;
  T     spare_q;
  logic push;
  logic pop;
  logic out_open;

  assign push = in_valid_i && spare_free_q;
  assign pop = out_valid_q && out_ready_i;
  assign out_open = !out_valid_q || pop;

  assign in_ready_o = spare_free_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_q;

  // skid control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      spare_free_q <= 1'b1;
    end else if (out_open) begin
      if (!spare_free_q) begin
        out_valid_q  <= 1'b1;
        spare_free_q <= 1'b1;
      end else begin
        out_valid_q <= push;
      end
    end else if (push) begin
      spare_free_q <= 1'b0;
    end
  end

  // skid payload
  always_ff @(posedge clk_i) begin
    if (out_open) begin
      if (!spare_free_q) begin
        out_q <= spare_q;
      end else if (push) begin
        out_q <= in_data_i;
      end
    end else if (push) begin
      spare_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_spare_behind_out :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) !spare_free_q |-> out_valid_q);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    !$isunknown({in_valid_i, out_ready_i}));
  // verilog_format: on
`endif

endmodule
