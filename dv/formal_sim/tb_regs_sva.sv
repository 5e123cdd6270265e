module tb_regs_sva;

  import hfps_pkg::*;

  localparam int unsigned Accesses = 3000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // one reset, in the first cycle
  initial begin
    #1 rst_ni = 1'b0;
    #9 rst_ni = 1'b1;
  end

  logic         awvalid = 1'b0;
  logic [ 11:0] awaddr = '0;
  logic         wvalid = 1'b0;
  logic [ 31:0] wdata = '0;
  logic [  3:0] wstrb = '0;
  logic         bready = 1'b0;
  logic         arvalid = 1'b0;
  logic [ 11:0] araddr = '0;
  logic         rready = 1'b0;
  logic         qreqn = 1'b1;
  logic         rd_req_ready = 1'b0;
  logic         rd_rsp_valid = 1'b0;
  logic [  1:0] rd_rsp_resp = '0;
  logic [255:0] rd_rsp_data = '0;
  logic         job_ready = 1'b0;
  logic         handoff = 1'b0;
  logic         cpl_done = 1'b0;
  logic         cpl_err = 1'b0;
  logic         rd_pending = 1'b0;
  logic         wr_pending = 1'b0;

  hfps_regs_fv u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_awvalid_i      (awvalid),
      .s_awaddr_i       (awaddr),
      .s_wvalid_i       (wvalid),
      .s_wdata_i        (wdata),
      .s_wstrb_i        (wstrb),
      .s_bready_i       (bready),
      .s_arvalid_i      (arvalid),
      .s_araddr_i       (araddr),
      .s_rready_i       (rready),
      .qreqn_i          (qreqn),
      .rd_req_ready_i   (rd_req_ready),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_resp_i    (rd_rsp_resp),
      .rd_rsp_data_i    (rd_rsp_data),
      .job_ready_i      (job_ready),
      .handoff_i        (handoff),
      .cpl_done_i       (cpl_done),
      .cpl_err_i        (cpl_err),
      .rd_pending_i     (rd_pending),
      .wr_pending_i     (wr_pending),
      .dbg_build_valid_i(1'b0),
      .dbg_max_valid_i  (1'b0)
  );

  bind hfps_regs_fv hfps_regs_sva u_sva (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fetch_last      (fetch_last),
      .fetch_req       (fetch_req),
      .fetch_open_q    (fetch_open_q),
      .may_fetch       (!halted && cring_room && !fetch_block && !bld_q),
      .cpl_okay        (cpl_done_i && !cpl_err_i),
      .dring_cons      (dring_cons),
      .dring_size      (dring_size),
      .cring_prod      (cring_prod),
      .cring_size      (cring_size),
      .halted          (halted),
      .bld_busy        (bld_q),
      .qacceptn        (qacceptn),
      .quiet           (!rd_req_valid && !job_valid && !desc_pending && !s_awready && !s_wready
                        && !s_arready),
      .cring_full      (cring_full),
      .doorbell_pending(dut.dring_prod_q != dring_cons)
  );

  // host accesses, each held until taken
  task automatic host_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk_i);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hf;
    bready  <= 1'b1;
    fork
      begin
        do @(posedge clk_i); while (!u_regs.s_awready);
        @(negedge clk_i);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk_i); while (!u_regs.s_wready);
        @(negedge clk_i);
        wvalid <= 1'b0;
      end
    join
    do @(posedge clk_i); while (!u_regs.s_bvalid);
    @(negedge clk_i);
    bready <= 1'b0;
  endtask

  task automatic host_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk_i);
    arvalid <= 1'b1;
    araddr  <= addr;
    rready  <= 1'b1;
    do @(posedge clk_i); while (!u_regs.s_arready);
    @(negedge clk_i);
    arvalid <= 1'b0;
    do @(posedge clk_i); while (!u_regs.s_rvalid);
    data = u_regs.s_rdata;
    @(negedge clk_i);
    rready <= 1'b0;
  endtask

  // memory port, sequencer and q-channel controller
  logic        seen_qacceptn = 1'b1;
  logic        seen_qdeny = 1'b0;
  int unsigned job_age;

  always @(posedge clk_i) begin
    seen_qacceptn <= u_regs.qacceptn;
    seen_qdeny    <= u_regs.qdeny;
  end

  always @(negedge clk_i) begin
    logic stopped;
    logic open;

    stopped = !u_regs.qacceptn;
    open = u_regs.smp_q;
    if (rst_ni) begin
      rd_req_ready <= !u_regs.slave_busy_q && ($urandom_range(0, 2) != 0);
      rd_rsp_valid <= u_regs.slave_busy_q && ($urandom_range(0, 2) != 0);
      rd_rsp_resp  <= ($urandom_range(0, 15) == 0) ? 2'b10 : 2'b00;
      rd_rsp_data  <= {8{$urandom}};
      job_ready    <= !u_regs.bld_q && ($urandom_range(0, 3) == 0);
      handoff      <= ($urandom_range(0, 5) == 0);
      job_age = open ? job_age + 1 : 0;
      cpl_done     <= open && !cpl_done && job_age > 4 && ($urandom_range(0, 7) == 0);
      cpl_err      <= ($urandom_range(0, 9) == 0);
      rd_pending   <= !stopped && ($urandom_range(0, 9) == 0);
      wr_pending   <= !stopped && ($urandom_range(0, 9) == 0);
      if (qreqn && seen_qacceptn && !seen_qdeny && $urandom_range(0, 39) == 0) begin
        qreqn <= 1'b0;
      end else if (!qreqn && (!seen_qacceptn || seen_qdeny) && $urandom_range(0, 7) == 0) begin
        qreqn <= 1'b1;
      end
    end
  end

  initial begin
    int unsigned missed;
    logic [31:0] data;
    logic [15:0] prod;
    logic [16:0] dsize;
    logic [16:0] csize;

    @(posedge rst_ni);
    dsize = 17'($urandom_range(2, 5));
    csize = 17'($urandom_range(2, 4));
    host_write(RegDringSize, 32'(dsize));
    host_write(RegCringSize, 32'(csize));
    prod = '0;
    for (int unsigned access = 0; access < Accesses; access++) begin
      case ($urandom_range(0, 9))
        0, 1, 2: begin
          prod = (17'(prod) + 1'b1 == dsize) ? '0 : prod + 1'b1;
          host_write(RegDringProd, 32'(prod));
        end
        3, 4: begin
          host_read(RegCringProd, data);
          host_write(RegCringCons, data);
        end
        5: host_write(RegIrqStatus, 32'h0000_000f);
        6: host_read(RegStatus, data);
        7: host_read(RegDringCons, data);
        default: repeat ($urandom_range(1, 20)) @(negedge clk_i);
      endcase
    end
    repeat (50) @(negedge clk_i);

    missed = u_regs.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
