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
  logic ready_q;
  (* keep *)
  logic spare_open_q;
  T     out_q;
  T     spare_q;
  logic spare_full;
  logic push;
  logic pop;
  logic out_open;

  // ready low with the output register valid means the spare is taken. Ready is also low in the
  // first cycle after reset, with both entries empty, so nothing is taken while the unit wakes.
  assign spare_full = out_valid_q && !ready_q;
  assign push = in_valid_i && ready_q;
  assign pop = out_valid_q && out_ready_i;
  assign out_open = !out_valid_q || pop;

  assign in_ready_o = ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_q;

  // skid control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      ready_q      <= 1'b0;
      spare_open_q <= 1'b0;
    end else if (out_open) begin
      out_valid_q  <= spare_full || push;
      ready_q      <= 1'b1;
      spare_open_q <= 1'b1;
    end else if (push) begin
      ready_q      <= 1'b0;
      spare_open_q <= 1'b0;
    end
  end

  // skid payload
  always_ff @(posedge clk_i) begin
    if (out_open) begin
      if (spare_full) begin
        out_q <= spare_q;
      end else if (push) begin
        out_q <= in_data_i;
      end
    end
  end

  // The spare is written in every cycle that it is empty, which keeps the output's ready and the
  // input's valid off its enable. It is read only after ready falls. Its enable is a copy of
  // ready, to keep the spare's load off the ready that the sender decodes.
  always_ff @(posedge clk_i) begin
    if (spare_open_q) begin
      spare_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // reset sampled at clock
  /* verilator lint_off SYNCASYNCNET */

  // reference queue of what was taken and not yet delivered
  logic       awake_q;
  logic [1:0] model_count_q;
  T           model_q      [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q       <= 1'b0;
      model_count_q <= '0;
    end else begin
      awake_q <= 1'b1;
      case ({push, pop})
        2'b10: begin
          model_q[model_count_q[0]] <= in_data_i;
          model_count_q <= model_count_q + 1'b1;
        end
        2'b01: begin
          model_q[0] <= model_q[1];
          model_count_q <= model_count_q - 1'b1;
        end
        2'b11: begin
          if (model_count_q == 2'd1) begin
            model_q[0] <= in_data_i;
          end else begin
            model_q[0] <= model_q[1];
            model_q[1] <= in_data_i;
          end
        end
        default: ;
      endcase
    end
  end

  a_model_depth :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) model_count_q <= 2'd2);
  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    out_valid_o == (model_count_q != '0));
  a_out_in_order :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    out_valid_o |-> out_data_o === model_q[0]);
  a_spare_open_copy :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) spare_open_q == ready_q);
  a_ready_low_full :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    awake_q && !in_ready_o |-> model_count_q == 2'd2);
  a_ready_high_room :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    awake_q && in_ready_o |-> model_count_q < 2'd2);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    !$isunknown({in_valid_i, out_ready_i}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
