module hfps_clocks
  import hfps_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             test_en_i,
    input  logic [Units-1:0] unit_en_i,
    output logic             rst_no,
    output logic             live_o,
    output logic [Units-1:0] unit_clk_o
);

  hfps_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_no),
      .live_o   (live_o)
  );

  for (genvar u = 0; u < Units; u++) begin : g_gate
    hfps_clkgate u_gate (
        .clk_i    (clk_i),
        .en_i     (unit_en_i[u]),
        .test_en_i(test_en_i),
        .clk_o    (unit_clk_o[u])
    );
  end

endmodule
