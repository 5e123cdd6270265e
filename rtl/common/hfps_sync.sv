module hfps_sync #(
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      q_o    <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      q_o    <= meta_q;
    end
  end

endmodule
