module hfps_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no,
    output logic live_o
);

  logic meta_q;
  logic sync_q;
  logic live_q;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // release as data for the register ports, one cycle behind sync_q. it must not sample meta_q as
  // well, because two registers on meta_q can resolve apart and open the ports while still in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= sync_q;
    end
  end

  assign rst_no = test_en_i ? rst_ni : sync_q;
  assign live_o = test_en_i ? rst_ni : live_q;

endmodule
