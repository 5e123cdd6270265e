/* verilator coverage_off */
module axil_host (
  input  logic        clk,
  input  logic        rst_n,

  output logic        awvalid,
  input  logic        awready,
  output logic [11:0] awaddr,
  output logic [2:0]  awprot,
  output logic        wvalid,
  input  logic        wready,
  output logic [31:0] wdata,
  output logic [3:0]  wstrb,
  input  logic        bvalid,
  output logic        bready,
  input  logic [1:0]  bresp,
  output logic        arvalid,
  input  logic        arready,
  output logic [11:0] araddr,
  output logic [2:0]  arprot,
  input  logic        rvalid,
  output logic        rready,
  input  logic [31:0] rdata,
  input  logic [1:0]  rresp
);

  int max_delay = 0;
  int errors = 0;
  bit busy = 0;
  longint unsigned accesses = 0;
  int writes_open = 0;
  int reads_open = 0;

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = 0;
    awprot = 0;
    wdata = 0;
    wstrb = 0;
    araddr = 0;
    arprot = 0;
  end

  task automatic lock();
    while (busy) @(posedge clk);
    busy = 1;
  endtask

  task automatic unlock();
    busy = 0;
  endtask

  task automatic pause(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic int random_delay();
    return (max_delay > 0) ? $urandom_range(max_delay) : 0;
  endfunction

  // address and data may be presented in either order
  task automatic write32(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hf);
    bit address_done = 0, data_done = 0;
    int address_wait, data_wait;
    lock();
    address_wait = random_delay();
    data_wait = random_delay();
    writes_open++;
    fork
      begin
        pause(address_wait);
        awvalid <= 1;
        awaddr <= addr;
        awprot <= 3'($urandom_range(7));
        do @(posedge clk); while (!awready);
        awvalid <= 0;
      end
      begin
        pause(data_wait);
        wvalid <= 1;
        wdata <= data;
        wstrb <= strobe;
        do @(posedge clk); while (!wready);
        wvalid <= 0;
      end
    join
    pause(random_delay());
    bready <= 1;
    do @(posedge clk); while (!bvalid);
    bready <= 0;
    writes_open--;
    if (bresp != 2'b00) begin
      errors++;
      $error("host: write of %h to %h got response %0d", data, addr, bresp);
    end
    accesses++;
    unlock();
  endtask

  task automatic read32(logic [11:0] addr, output logic [31:0] data);
    lock();
    reads_open++;
    pause(random_delay());
    arvalid <= 1;
    araddr <= addr;
    arprot <= 3'($urandom_range(7));
    do @(posedge clk); while (!arready);
    arvalid <= 0;
    pause(random_delay());
    rready <= 1;
    do @(posedge clk); while (!rvalid);
    rready <= 0;
    data = rdata;
    reads_open--;
    if (rresp != 2'b00) begin
      errors++;
      $error("host: read of %h got response %0d", addr, rresp);
    end
    if ($isunknown(rdata)) begin
      errors++;
      $error("host: read of %h returned unknown bits %h", addr, rdata);
    end
    accesses++;
    unlock();
  endtask

  // abandon any access in flight, for a reset in mid-traffic
  task automatic drop();
    awvalid <= 0;
    wvalid <= 0;
    bready <= 0;
    arvalid <= 0;
    rready <= 0;
    busy = 0;
    writes_open = 0;
    reads_open = 0;
  endtask

  // the slave answers only what was asked, and holds a response until taken
  a_b_held: assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable(bresp))
    else $error("host: bvalid dropped before bready");
  a_r_held: assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
    else $error("host: rvalid dropped or data changed before rready");
  a_b_asked: assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> writes_open > 0)
    else $error("host: write response without a write");
  a_r_asked: assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> reads_open > 0)
    else $error("host: read data without a read");

endmodule
/* verilator coverage_on */
