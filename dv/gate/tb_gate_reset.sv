module tb_gate_reset;
  import tb_pkg::*;

  localparam int ID_BITS = hfps_pkg::CFG.id_bits;
  localparam int ADDR_BITS = hfps_pkg::CFG.addr_bits;
  localparam int DATA_BITS = hfps_pkg::CFG.data_bits;
  localparam int CONTROL_COUNT = 14;
  localparam int ACCESS_LIMIT = 64;
  localparam int SLAVE_CLOSED_EDGES = 3;
  localparam int MASTER_CLOSED_EDGES = 2;

  // the reset level is unknown until the first reset, as at power-up
  logic clk = 0;
  logic rst_n;

  always #5 clk = ~clk;

  // register slave, driven by the testbench in the falling half of each cycle
  logic s_axil_awvalid = 0, s_axil_awready;
  logic [11:0] s_axil_awaddr = 0;
  logic s_axil_wvalid = 0, s_axil_wready;
  logic [31:0] s_axil_wdata = 0;
  logic [ 3:0] s_axil_wstrb = 0;
  logic s_axil_bvalid, s_axil_bready = 0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 0, s_axil_arready;
  logic [11:0] s_axil_araddr = 0;
  logic s_axil_rvalid, s_axil_rready = 0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // memory master, an idle slave that would take any request
  logic m_axi_awvalid;
  logic [ID_BITS-1:0] m_axi_awid;
  logic [ADDR_BITS-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [DATA_BITS-1:0] m_axi_wdata;
  logic [DATA_BITS/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [ID_BITS-1:0] m_axi_arid;
  logic [ADDR_BITS-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;

  logic irq;
  logic qacceptn, qdeny, qactive;

  hfps_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_en_i(1'b0),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid('0),
      .m_axi_bresp(2'b00),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(1'b0),
      .irq_o(irq),
      .qreqn_i(1'b1),
      .qacceptn_o(qacceptn),
      .qdeny_o(qdeny),
      .qactive_o(qactive)
  );

  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle++;

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // control outputs

  function automatic logic [CONTROL_COUNT-1:0] control();
    return {
      irq,
      qacceptn,
      qdeny,
      qactive,
      s_axil_awready,
      s_axil_wready,
      s_axil_arready,
      s_axil_bvalid,
      s_axil_rvalid,
      m_axi_arvalid,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_rready,
      m_axi_bready
    };
  endfunction

  function automatic string control_text();
    string names[CONTROL_COUNT] = '{
        "irq",
        "qacceptn",
        "qdeny",
        "qactive",
        "awready",
        "wready",
        "arready",
        "bvalid",
        "rvalid",
        "m_arvalid",
        "m_awvalid",
        "m_wvalid",
        "m_rready",
        "m_bready"
    };
    logic [CONTROL_COUNT-1:0] value = control();
    string text = "";
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      text = {text, $sformatf(" %s=%b", names[i], value[CONTROL_COUNT-1-i])};
    end
    return text;
  endfunction

  // readies and valids that must stay low while the logic behind them is in reset
  function automatic logic [7:0] port_gates();
    return {
      s_axil_awready,
      s_axil_wready,
      s_axil_arready,
      m_axi_arvalid,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_rready,
      m_axi_bready
    };
  endfunction

  // Outputs are read 3 time units before each rising edge, so every check
  // sees what that edge samples, after the inputs driven at the falling edge.
  int edges_in_reset = 0;
  int edges_after_reset = 0;
  bit released = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) edges_in_reset <= edges_in_reset + 1;
    if (released) edges_after_reset <= edges_after_reset + 1;
    else edges_after_reset <= 0;
  end

  bit trace;

  initial trace = $test$plusargs("trace");

  always @(negedge clk) begin
    #2;
    if (trace)
      $display(
          "%0t reset %b edges %0d/%0d arvalid %b%s",
          $time,
          rst_n,
          edges_in_reset,
          edges_after_reset,
          s_axil_arvalid,
          control_text()
      );
    if (rst_n === 1'b0 && edges_in_reset > 0)
      check(port_gates() === '0, $sformatf("a ready or valid is not low in reset:%s", control_text()
            ));
    if (released) begin
      check(!$isunknown(control()), $sformatf(
            "unknown control output %0d edges after reset:%s", edges_after_reset, control_text()));
      if (edges_after_reset < SLAVE_CLOSED_EDGES)
        check({s_axil_awready, s_axil_wready, s_axil_arready} === '0, $sformatf(
              "a register slave ready is high at edge %0d after reset:%s",
              edges_after_reset + 1,
              control_text()
              ));
      if (edges_after_reset < MASTER_CLOSED_EDGES) begin
        check({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready} === '0,
              $sformatf(
              "a memory master valid or ready is high at edge %0d after reset:%s",
              edges_after_reset + 1,
              control_text()
              ));
        check(irq === 1'b0 && qacceptn === 1'b1 && qdeny === 1'b0, $sformatf(
              "interrupt or Q-Channel not in its reset state:%s", control_text()));
      end
    end
  end

  // reset and register accesses, each driven from a falling edge

  task automatic hold_reset(int edges);
    if (rst_n !== 1'b0) begin
      @(negedge clk);
      rst_n = 0;
    end
    released = 0;
    repeat (edges) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    released = 1;
  endtask

  // leaves the testbench at the falling edge before the first cycle after the window, or
  // +early cycles before it
  int early;

  initial if (!$value$plusargs("early=%d", early)) early = 0;

  task automatic to_first_cycle();
    repeat (SLAVE_CLOSED_EDGES - early) @(negedge clk);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, output int accept_at,
                          output int data_at);
    bit taken = 0;
    bit answered = 0;
    accept_at = -1;
    data_at = -1;
    data = 'x;
    s_axil_arvalid = 1;
    s_axil_araddr = addr;
    s_axil_rready = 1;
    for (int n = 0; n < ACCESS_LIMIT && !answered; n++) begin
      #2;
      if (!taken && s_axil_arready === 1'b1) begin
        taken = 1;
        accept_at = n;
      end
      if (taken && s_axil_rvalid === 1'b1) begin
        answered = 1;
        data_at = n;
        data = s_axil_rdata;
        check(s_axil_rresp === 2'b00, $sformatf("read of %h answered %b", addr, s_axil_rresp));
      end
      @(negedge clk);
      if (taken) s_axil_arvalid = 0;
    end
    s_axil_arvalid = 0;
    s_axil_rready  = 0;
    check(answered, $sformatf("read of %h not answered within %0d cycles", addr, ACCESS_LIMIT));
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, output int accept_at,
                           output int answer_at);
    bit address_taken = 0;
    bit data_taken = 0;
    bit answered = 0;
    accept_at = -1;
    answer_at = -1;
    s_axil_awvalid = 1;
    s_axil_awaddr = addr;
    s_axil_wvalid = 1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hf;
    s_axil_bready = 1;
    for (int n = 0; n < ACCESS_LIMIT && !answered; n++) begin
      #2;
      if (!address_taken && s_axil_awready === 1'b1) address_taken = 1;
      if (!data_taken && s_axil_wready === 1'b1) data_taken = 1;
      if (address_taken && data_taken && accept_at < 0) accept_at = n;
      if (address_taken && data_taken && s_axil_bvalid === 1'b1) begin
        answered  = 1;
        answer_at = n;
        check(s_axil_bresp === 2'b00, $sformatf("write to %h answered %b", addr, s_axil_bresp));
      end
      @(negedge clk);
      if (address_taken) s_axil_awvalid = 0;
      if (data_taken) s_axil_wvalid = 0;
    end
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_bready  = 0;
    check(answered, $sformatf("write to %h not answered within %0d cycles", addr, ACCESS_LIMIT));
  endtask

  // With +first_cycle the access presented in the first cycle after the
  // window must be taken as fast as one in steady state, not merely answered.
  // One presented +early cycles before that must wait exactly those cycles.
  bit first_cycle;

  initial first_cycle = $test$plusargs("first_cycle");

  function automatic void compare_latency(string kind, int first_accept, int first_answer,
                                          int steady_accept, int steady_answer);
    string text = $sformatf(
        "first %s after reset taken after %0d and answered after %0d cycles, in steady state %0d and %0d",
        kind,
        first_accept,
        first_answer,
        steady_accept,
        steady_answer
    );
    $display("%s", text);
    if (first_cycle)
      check(first_accept == steady_accept + early && first_answer == steady_answer + early, text);
  endfunction

  // a few idle cycles between accesses in steady state
  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  initial begin
    int reset_edges;
    logic [31:0] value;
    int first_accept, first_answer, steady_accept, steady_answer;

    if (!$value$plusargs("reset_edges=%d", reset_edges)) reset_edges = 1;
    $display("reset held for %0d rising edge(s)", reset_edges);

    // from power-up, with every flop unknown, the reset falls before the first edge
    #1 rst_n = 0;
    hold_reset(reset_edges);
    to_first_cycle();
    read_reg(REG_ID, value, first_accept, first_answer);
    check(value === ID_VALUE, $sformatf("ID reads %h in the first cycle after reset", value));
    idle(3);
    read_reg(REG_ID, value, steady_accept, steady_answer);
    check(value === ID_VALUE, $sformatf("ID reads %h", value));
    compare_latency("read", first_accept, first_answer, steady_accept, steady_answer);
    read_reg(REG_STATUS, value, steady_accept, steady_answer);
    check(value === 32'h0, $sformatf("STATUS %h after reset", value));
    read_reg(REG_IRQ_STATUS, value, steady_accept, steady_answer);
    check(value === 32'h0, $sformatf("IRQ_STATUS %h after reset", value));

    // a second reset from a known state, with a write in the first cycle after it
    write_reg(REG_IRQ_ENABLE, 32'hf, steady_accept, steady_answer);
    idle(3);
    write_reg(REG_DRING_BASE_LO, 32'h0000_0a40, steady_accept, steady_answer);
    read_reg(REG_IRQ_ENABLE, value, first_accept, first_answer);
    check(value === 32'hf, $sformatf("IRQ_ENABLE reads %h before the second reset", value));
    hold_reset(reset_edges);
    to_first_cycle();
    write_reg(REG_DRING_BASE_LO, 32'h0000_1240, first_accept, first_answer);
    compare_latency("write", first_accept, first_answer, steady_accept, steady_answer);
    read_reg(REG_DRING_BASE_LO, value, first_accept, first_answer);
    check(value === 32'h0000_1240, $sformatf("DRING_BASE_LO reads %h after the write", value));
    read_reg(REG_IRQ_ENABLE, value, first_accept, first_answer);
    check(value === 32'h0, $sformatf("IRQ_ENABLE reads %h after the second reset", value));
    idle(20);

    $display("test gate_reset: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
