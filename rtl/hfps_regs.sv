module hfps_regs
  import hfps_pkg::*;
#(
    // shadows the package default
    /* verilator lint_off VARHIDDEN */
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type job_t = hfps_pkg::job_t,
    parameter type rd_req_t = hfps_pkg::rd_req_t,
    parameter type rd_rsp_t = hfps_pkg::rd_rsp_t,
    parameter type dbg_req_t = hfps_pkg::dbg_req_t
) (
    input logic clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic live_i,

    // register slave
    input  logic        s_awvalid_i,
    output logic        s_awready_o,
    input  logic [11:0] s_awaddr_i,
    input  logic        s_wvalid_i,
    output logic        s_wready_o,
    input  logic [31:0] s_wdata_i,
    input  logic [ 3:0] s_wstrb_i,
    output logic        s_bvalid_o,
    input  logic        s_bready_i,
    output logic [ 1:0] s_bresp_o,
    input  logic        s_arvalid_i,
    output logic        s_arready_o,
    input  logic [11:0] s_araddr_i,
    output logic        s_rvalid_o,
    input  logic        s_rready_i,
    output logic [31:0] s_rdata_o,
    output logic [ 1:0] s_rresp_o,

    output logic irq_o,

    // descriptor and debug reads
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    output logic    rd_rsp_ready_o,
    input  rd_rsp_t rd_rsp_i,

    // sequencer handshake
    output logic                   job_valid_o,
    input  logic                   job_ready_i,
    output job_t                        job_o,
    input  seq_status_t                 status_i,
    input  logic        [CountBits-1:0] iteration_i,
    output logic                        abort_o,
    output logic                        checkpoint_valid_o,
    output logic        [CountBits-1:0] checkpoint_o,
    output logic                        resume_o,
    output logic                        halted_o,

    // completion ring
    output logic     [CFG.addr_bits-1:0] cpl_addr_o,
    input  logic                         cpl_done_i,
    input  logic                         cpl_err_i,
    input  logic     [              1:0] cpl_resp_i,
    // record fields read: tag, status, client
    /* verilator lint_off UNUSEDSIGNAL */
    input  cpl_t                         cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bus_err_t                     cpl_buserr_i,

    // debug window
    output logic      dbg_req_valid_o,
    output dbg_req_t  dbg_req_o,
    input  logic      dbg_build_valid_i,
    input  dbg_data_t dbg_build_data_i,
    input  logic      dbg_max_valid_i,
    input  dbg_data_t dbg_max_data_i,

    input perf_t perf_i,

    // power control
    input  logic fetch_block_i,
    input  logic qstopped_i,
    output logic regs_busy_o,
    output logic desc_pending_o
);

  localparam int unsigned BusAddrBits = CFG.addr_bits;
  localparam int unsigned IndexBits = 16;
  localparam int unsigned SizeBits = 17;
  localparam int unsigned HighBits = BusAddrBits - 32;
  localparam int unsigned DescShift = 6;
  localparam int unsigned CplShift = 5;
  localparam int unsigned DescLowBits = DescShift + IndexBits;
  localparam int unsigned CplLowBits = CplShift + IndexBits;
  localparam int unsigned IrqBits = 4;
  localparam int unsigned DbgAddrBits = 20;
  localparam logic [CFG.lid_bits-1:0] FetchId = CFG.lid_bits'(0);
  localparam logic [CFG.lid_bits-1:0] DbgId = CFG.lid_bits'(1);

  // interrupt bits
  localparam int unsigned IrqCplPending = 0;
  localparam int unsigned IrqCplError = 1;
  localparam int unsigned IrqPaused = 2;
  localparam int unsigned IrqFetchError = 3;

  // register interface
  logic        wr_valid;
  logic [11:0] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  // read mux is combinational
  /* verilator lint_off UNUSEDSIGNAL */
  logic        rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [11:0] rd_addr;
  logic [31:0] rd_data;
  logic        axil_busy;

  hfps_regs_axil #(
      .ADDR_BITS(12),
      .DATA_BITS(32)
  ) u_axil (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .live_i     (live_i),
      .enable_i   (!qstopped_i),
      .s_awvalid_i(s_awvalid_i),
      .s_awready_o(s_awready_o),
      .s_awaddr_i (s_awaddr_i),
      .s_wvalid_i (s_wvalid_i),
      .s_wready_o (s_wready_o),
      .s_wdata_i  (s_wdata_i),
      .s_wstrb_i  (s_wstrb_i),
      .s_bvalid_o (s_bvalid_o),
      .s_bready_i (s_bready_i),
      .s_bresp_o  (s_bresp_o),
      .s_arvalid_i(s_arvalid_i),
      .s_arready_o(s_arready_o),
      .s_araddr_i (s_araddr_i),
      .s_rvalid_o (s_rvalid_o),
      .s_rready_i (s_rready_i),
      .s_rdata_o  (s_rdata_o),
      .s_rresp_o  (s_rresp_o),
      .wr_valid_o (wr_valid),
      .wr_addr_o  (wr_addr),
      .wr_data_o  (wr_data),
      .wr_strb_o  (wr_strb),
      .rd_valid_o (rd_valid),
      .rd_addr_o  (rd_addr),
      .rd_data_i  (rd_data),
      .busy_o     (axil_busy)
  );

  // byte lanes select nothing
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hit(logic [11:0] addr, logic [11:0] offset);
    return addr[11:2] == offset[11:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [IndexBits-1:0] ring_next(logic [IndexBits-1:0] index,
                                                     logic [SizeBits-1:0] size);
    logic [SizeBits-1:0] incremented;
    incremented = SizeBits'(index) + 1'b1;
    return (incremented == size) ? '0 : incremented[IndexBits-1:0];
  endfunction

  // index two slots ahead, for a ring of at least two slots
  function automatic logic [IndexBits-1:0] ring_after(logic [IndexBits-1:0] index,
                                                      logic [SizeBits-1:0] size);
    logic [SizeBits-1:0] incremented;
    incremented = SizeBits'(index) + SizeBits'(2);
    if (incremented == size) begin
      return '0;
    end else if (incremented == size + 1'b1) begin
      return IndexBits'(1);
    end
    return incremented[IndexBits-1:0];
  endfunction

  // register state
  logic    [   31:DescShift] dring_base_lo_q;
  logic    [   HighBits-1:0] dring_base_hi_q;
  logic    [   SizeBits-1:0] dring_size_q;
  logic    [  IndexBits-1:0] dring_prod_q;
  logic    [  IndexBits-1:0] dring_cons_q;
  logic    [    31:CplShift] cring_base_lo_q;
  logic    [   HighBits-1:0] cring_base_hi_q;
  logic    [   SizeBits-1:0] cring_size_q;
  logic    [  IndexBits-1:0] cring_prod_q;
  logic    [  IndexBits-1:0] cring_cons_q;
  logic                      cpl_error_q;
  logic                      fetch_error_q;
  logic    [    IrqBits-1:0] irq_enable_q;
  logic                      irq_q;
  logic                      checkpoint_en_q;
  logic    [  CountBits-1:0] checkpoint_q;
  logic                      abort_q;
  logic                      resume_q;
  logic    [           31:0] cpl_err_tag_q;
  logic    [            7:0] cpl_err_status_q;
  logic    [            2:0] cpl_err_client_q;
  logic                      handed_q;
  bus_err_t                  bus_err_q;
  logic    [BusAddrBits-1:0] cpl_addr_q;
  logic    [            3:0] dbg_ctrl_q;
  logic    [DbgAddrBits-1:0] dbg_addr_q;

  logic    [    IrqBits-1:0] irq_status;
  logic                      halted;
  logic                      cring_free;
  logic                      fetch_start;
  logic                      fetch_done;
  logic                      fetch_error;
  logic                      fetch_port_busy;
  logic                      fetch_busy;
  logic                      fetch_rd_valid;
  rd_req_t                   fetch_rd_req;
  logic                      job_take;
  logic                      dbg_start;
  logic                      dbg_busy;

  // masked write value
  logic    [           31:0] wr_old;
  logic    [           31:0] wr_new;

  always_comb begin
    wr_old = '0;
    if (hit(wr_addr, RegDringBaseLo)) begin
      wr_old = {dring_base_lo_q, DescShift'(0)};
    end else if (hit(wr_addr, RegDringBaseHi)) begin
      wr_old = 32'(dring_base_hi_q);
    end else if (hit(wr_addr, RegDringSize)) begin
      wr_old = 32'(dring_size_q);
    end else if (hit(wr_addr, RegDringProd)) begin
      wr_old = 32'(dring_prod_q);
    end else if (hit(wr_addr, RegCringBaseLo)) begin
      wr_old = {cring_base_lo_q, CplShift'(0)};
    end else if (hit(wr_addr, RegCringBaseHi)) begin
      wr_old = 32'(cring_base_hi_q);
    end else if (hit(wr_addr, RegCringSize)) begin
      wr_old = 32'(cring_size_q);
    end else if (hit(wr_addr, RegCringCons)) begin
      wr_old = 32'(cring_cons_q);
    end else if (hit(wr_addr, RegIrqEnable)) begin
      wr_old = 32'(irq_enable_q);
    end else if (hit(wr_addr, RegCheckpoint)) begin
      wr_old = {checkpoint_en_q, (31 - CountBits)'(0), checkpoint_q};
    end else if (hit(wr_addr, RegDbgCtrl)) begin
      wr_old = 32'(dbg_ctrl_q);
    end else if (hit(wr_addr, RegDbgAddr)) begin
      wr_old = 32'(dbg_addr_q);
    end
  end

  assign wr_new = merge(wr_old, wr_data, wr_strb);

  // descriptor fetch
  logic [          BusAddrBits-1:0] fetch_addr;
  logic [              IndexBits:0] fetch_low;
  logic [BusAddrBits-1:DescLowBits] dring_upper;
  logic [BusAddrBits-1:DescLowBits] dring_upper_next_q;
  logic [            IndexBits-1:0] cring_next_q;
  logic [            IndexBits-1:0] cring_after_q;
  logic                             cring_fresh_q;

  // the next two producer indices are registered to keep the wrap off the fetch start. They lag
  // a change of the producer index or the ring size by a cycle, so no fetch starts then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cring_next_q  <= '0;
      cring_after_q <= '0;
      cring_fresh_q <= 1'b0;
    end else begin
      cring_next_q  <= ring_next(cring_prod_q, cring_size_q);
      cring_after_q <= ring_after(cring_prod_q, cring_size_q);
      cring_fresh_q <= !cpl_done_i && !(wr_valid && hit(wr_addr, RegCringSize));
    end
  end

  // The slot address adds the index to the base bits beside it, and its carry selects the upper
  // base bits or their increment, which is registered. The increment lags a base write by a
  // cycle, which no fetch can see, because the doorbell is a write of its own.
  assign dring_upper = {dring_base_hi_q, dring_base_lo_q[31:DescLowBits]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dring_upper_next_q <= (BusAddrBits - DescLowBits)'(1);
    end else begin
      dring_upper_next_q <= dring_upper + 1'b1;
    end
  end

  assign fetch_low = (IndexBits + 1)'(dring_base_lo_q[DescLowBits-1:DescShift])
                   + (IndexBits + 1)'(dring_cons_q);
  assign fetch_addr = {
    fetch_low[IndexBits] ? dring_upper_next_q : dring_upper,
    fetch_low[IndexBits-1:0],
    DescShift'(0)
  };
  assign halted = cpl_error_q;
  assign cring_free = cring_fresh_q && (cring_next_q != cring_cons_q)
                   && (!status_i.smp_busy || (cring_after_q != cring_cons_q));
  // a debug read that starts in the same cycle goes first, so the fetch never overlaps a
  // served read and the read never sees the fetched job replace the one it addresses.
  assign fetch_start = !fetch_busy && !handed_q && !status_i.bld_busy && !halted && !fetch_block_i
                    && (dring_prod_q != dring_cons_q) && cring_free && !dbg_busy && !dbg_start;
  assign job_take = job_valid_o && job_ready_i;

  // the sequencer shows a taken job as busy from the next cycle, so the take itself blocks
  // fetches and debug reads for that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= 1'b0;
    end else begin
      handed_q <= job_take;
    end
  end

  hfps_regs_fetch #(
      .CFG     (CFG),
      .job_t   (job_t),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .LOCAL_ID(FetchId)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (fetch_start),
      .addr_i        (fetch_addr),
      .smp_busy_i    (status_i.smp_busy),
      .rd_req_valid_o(fetch_rd_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (fetch_rd_req),
      .rd_rsp_valid_i(rd_rsp_valid_i && rd_rsp_i.id == FetchId),
      .rd_rsp_i      (rd_rsp_i),
      .done_o        (fetch_done),
      .error_o       (fetch_error),
      .port_busy_o   (fetch_port_busy),
      .busy_o        (fetch_busy),
      .job_valid_o   (job_valid_o),
      .job_ready_i   (job_ready_i),
      .job_o         (job_o)
  );

  // debug window
  logic      dbg_refuse;
  logic      dbg_rd_valid;
  rd_req_t   dbg_rd_req;
  logic      dbg_done;
  logic      dbg_refused;
  logic      dbg_bus_error;
  dbg_data_t dbg_data;

  assign dbg_start  = wr_valid && hit(wr_addr, RegDbgCtrl) && !dbg_busy;

  // served while both slots are empty or the sample slot is paused
  assign dbg_refuse = fetch_busy || handed_q
                   || ((status_i.bld_busy || status_i.smp_busy) && !status_i.paused);

  hfps_regs_dbg #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .rd_rsp_t (rd_rsp_t),
      .dbg_req_t(dbg_req_t),
      .LOCAL_ID (DbgId)
  ) u_dbg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (dbg_start),
      .select_i         (wr_new[3:0]),
      .addr_i           (dbg_addr_q),
      .refuse_i         (dbg_refuse),
      .dist_base_i      (status_i.dbg_dist_addr),
      .dbg_req_valid_o  (dbg_req_valid_o),
      .dbg_req_o        (dbg_req_o),
      .dbg_build_valid_i(dbg_build_valid_i),
      .dbg_build_data_i (dbg_build_data_i),
      .dbg_max_valid_i  (dbg_max_valid_i),
      .dbg_max_data_i   (dbg_max_data_i),
      .port_free_i      (!fetch_port_busy),
      .rd_req_valid_o   (dbg_rd_valid),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (dbg_rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid_i && rd_rsp_i.id == DbgId),
      .rd_rsp_i         (rd_rsp_i),
      .busy_o           (dbg_busy),
      .done_o           (dbg_done),
      .refused_o        (dbg_refused),
      .bus_error_o      (dbg_bus_error),
      .data_o           (dbg_data)
  );

  // shared read port
  assign rd_req_valid_o = fetch_rd_valid || dbg_rd_valid;
  assign rd_req_o = dbg_rd_valid ? dbg_rd_req : fetch_rd_req;
  assign rd_rsp_ready_o = 1'b1;

  // register writes and ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dring_base_lo_q  <= '0;
      dring_base_hi_q  <= '0;
      dring_size_q     <= '0;
      dring_prod_q     <= '0;
      dring_cons_q     <= '0;
      cring_base_lo_q  <= '0;
      cring_base_hi_q  <= '0;
      cring_size_q     <= '0;
      cring_prod_q     <= '0;
      cring_cons_q     <= '0;
      cpl_error_q      <= 1'b0;
      fetch_error_q    <= 1'b0;
      irq_enable_q     <= '0;
      checkpoint_en_q  <= 1'b0;
      checkpoint_q     <= '0;
      abort_q          <= 1'b0;
      resume_q         <= 1'b0;
      cpl_err_tag_q    <= '0;
      cpl_err_status_q <= '0;
      cpl_err_client_q <= '0;
      dbg_ctrl_q       <= '0;
      dbg_addr_q       <= '0;
    end else begin
      abort_q  <= 1'b0;
      resume_q <= 1'b0;

      if (wr_valid) begin
        if (hit(wr_addr, RegDringBaseLo)) begin
          dring_base_lo_q <= wr_new[31:DescShift];
        end
        if (hit(wr_addr, RegDringBaseHi)) begin
          dring_base_hi_q <= wr_new[HighBits-1:0];
        end
        if (hit(wr_addr, RegDringSize)) begin
          dring_size_q <= wr_new[SizeBits-1:0];
        end
        if (hit(wr_addr, RegDringProd)) begin
          dring_prod_q <= wr_new[IndexBits-1:0];
        end
        if (hit(wr_addr, RegCringBaseLo)) begin
          cring_base_lo_q <= wr_new[31:CplShift];
        end
        if (hit(wr_addr, RegCringBaseHi)) begin
          cring_base_hi_q <= wr_new[HighBits-1:0];
        end
        if (hit(wr_addr, RegCringSize)) begin
          cring_size_q <= wr_new[SizeBits-1:0];
        end
        if (hit(wr_addr, RegCringCons)) begin
          cring_cons_q <= wr_new[IndexBits-1:0];
        end
        if (hit(wr_addr, RegIrqStatus) && wr_strb[0]) begin
          if (wr_data[IrqCplError]) begin
            cpl_error_q <= 1'b0;
          end
          if (wr_data[IrqFetchError]) begin
            fetch_error_q <= 1'b0;
          end
        end
        if (hit(wr_addr, RegIrqEnable)) begin
          irq_enable_q <= wr_new[IrqBits-1:0];
        end
        if (hit(wr_addr, RegAbort) && wr_strb[0]) begin
          abort_q <= wr_data[0];
        end
        if (hit(wr_addr, RegCheckpoint)) begin
          checkpoint_q <= wr_new[CountBits-1:0];
          checkpoint_en_q <= wr_new[31];
        end
        if (hit(wr_addr, RegResume) && wr_strb[0]) begin
          resume_q <= wr_data[0];
        end
        if (hit(wr_addr, RegDbgCtrl)) begin
          dbg_ctrl_q <= wr_new[3:0];
        end
        if (hit(wr_addr, RegDbgAddr)) begin
          dbg_addr_q <= wr_new[DbgAddrBits-1:0];
        end
      end

      // hardware updates win over a host write in the same cycle
      if (fetch_done) begin
        dring_cons_q <= ring_next(dring_cons_q, dring_size_q);
      end
      if (fetch_error) begin
        fetch_error_q <= 1'b1;
      end
      if (cpl_done_i && !cpl_err_i) begin
        cring_prod_q <= ring_next(cring_prod_q, cring_size_q);
      end
      if (cpl_done_i && cpl_err_i) begin
        cpl_error_q      <= 1'b1;
        cpl_err_tag_q    <= cpl_i.tag;
        cpl_err_status_q <= cpl_i.status;
        cpl_err_client_q <= cpl_i.client;
      end
    end
  end

  // bus error registers follow the records, except those of jobs that failed their fetch or
  // their descriptor check
  logic record_checked;

  assign record_checked = (cpl_i.status != StatusDescError)
                       && !(cpl_i.status == StatusBusError && cpl_i.client == ClientDesc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_q <= '0;
    end else if (cpl_done_i && record_checked) begin
      if (cpl_buserr_i.valid) begin
        bus_err_q <= cpl_buserr_i;
      end else if (cpl_err_i) begin
        bus_err_q.valid <= 1'b1;
        bus_err_q.client <= ClientOut;
        bus_err_q.resp <= cpl_resp_i;
        bus_err_q.addr <= cpl_addr_q;
      end else begin
        bus_err_q <= '0;
      end
    end
  end

  // Record address, with the carry select of the fetch address. The low sum is registered
  // before the select, so the address follows the producer index two cycles late. The next
  // record is taken at least four cycles after the completion that moves the index, and the ring
  // base is rewritten only while no job runs.
  logic [BusAddrBits-1:CplLowBits] cring_upper;
  logic [BusAddrBits-1:CplLowBits] cring_upper_next_q;
  logic [             IndexBits:0] cpl_low_q;

  assign cring_upper = {cring_base_hi_q, cring_base_lo_q[31:CplLowBits]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cring_upper_next_q <= (BusAddrBits - CplLowBits)'(1);
      cpl_low_q          <= '0;
      cpl_addr_q         <= '0;
    end else begin
      cring_upper_next_q <= cring_upper + 1'b1;
      cpl_low_q          <= (IndexBits + 1)'(cring_base_lo_q[CplLowBits-1:CplShift])
                          + (IndexBits + 1)'(cring_prod_q);
      cpl_addr_q         <= {
        cpl_low_q[IndexBits] ? cring_upper_next_q : cring_upper,
        cpl_low_q[IndexBits-1:0],
        CplShift'(0)
      };
    end
  end

  assign cpl_addr_o = cpl_addr_q;

  // interrupt status
  assign irq_status[IrqCplPending] = (cring_prod_q != cring_cons_q);
  assign irq_status[IrqCplError] = cpl_error_q;
  assign irq_status[IrqPaused] = status_i.paused;
  assign irq_status[IrqFetchError] = fetch_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // sequencer controls
  assign abort_o = abort_q;
  assign resume_o = resume_q;
  assign checkpoint_valid_o = checkpoint_en_q;
  assign checkpoint_o = checkpoint_q;
  assign halted_o = halted;

  // register reads
  always_comb begin
    rd_data = '0;
    if (hit(rd_addr, RegId)) begin
      rd_data = IdValue;
    end else if (hit(rd_addr, RegVersion)) begin
      rd_data = VersionValue;
    end else if (hit(rd_addr, RegDringBaseLo)) begin
      rd_data = {dring_base_lo_q, DescShift'(0)};
    end else if (hit(rd_addr, RegDringBaseHi)) begin
      rd_data = 32'(dring_base_hi_q);
    end else if (hit(rd_addr, RegDringSize)) begin
      rd_data = 32'(dring_size_q);
    end else if (hit(rd_addr, RegDringProd)) begin
      rd_data = 32'(dring_prod_q);
    end else if (hit(rd_addr, RegDringCons)) begin
      rd_data = 32'(dring_cons_q);
    end else if (hit(rd_addr, RegCringBaseLo)) begin
      rd_data = {cring_base_lo_q, CplShift'(0)};
    end else if (hit(rd_addr, RegCringBaseHi)) begin
      rd_data = 32'(cring_base_hi_q);
    end else if (hit(rd_addr, RegCringSize)) begin
      rd_data = 32'(cring_size_q);
    end else if (hit(rd_addr, RegCringProd)) begin
      rd_data = 32'(cring_prod_q);
    end else if (hit(rd_addr, RegCringCons)) begin
      rd_data = 32'(cring_cons_q);
    end else if (hit(rd_addr, RegIrqStatus)) begin
      rd_data = 32'(irq_status);
    end else if (hit(rd_addr, RegIrqEnable)) begin
      rd_data = 32'(irq_enable_q);
    end else if (hit(rd_addr, RegStatus)) begin
      rd_data[0]     = status_i.active;
      rd_data[1]     = status_i.paused;
      rd_data[2]     = halted;
      rd_data[6:4]   = status_i.phase;
      rd_data[8]     = dbg_busy;
      rd_data[9]     = status_i.bld_busy;
      rd_data[10]    = status_i.smp_busy;
      rd_data[11]    = status_i.bld_serial;
      rd_data[14:12] = status_i.bld_phase;
    end else if (hit(rd_addr, RegCheckpoint)) begin
      rd_data = {checkpoint_en_q, (31 - CountBits)'(0), checkpoint_q};
    end else if (hit(rd_addr, RegCplErrTag)) begin
      rd_data = cpl_err_tag_q;
    end else if (hit(rd_addr, RegCplErrStatus)) begin
      rd_data = 32'({cpl_err_client_q, cpl_err_status_q});
    end else if (hit(rd_addr, RegBusErrInfo)) begin
      rd_data = 32'({bus_err_q.resp, bus_err_q.client, bus_err_q.valid});
    end else if (hit(rd_addr, RegBusErrAddrLo)) begin
      rd_data = bus_err_q.addr[31:0];
    end else if (hit(rd_addr, RegBusErrAddrHi)) begin
      rd_data = 32'(bus_err_q.addr[BusAddrBits-1:32]);
    end else if (hit(rd_addr, RegJobTag)) begin
      rd_data = status_i.tag;
    end else if (hit(rd_addr, RegIteration)) begin
      rd_data = 32'(iteration_i);
    end else if (hit(rd_addr, RegBuildTag)) begin
      rd_data = status_i.bld_tag;
    end else if (hit(rd_addr, RegDbgCtrl)) begin
      rd_data = 32'(dbg_ctrl_q);
    end else if (hit(rd_addr, RegDbgAddr)) begin
      rd_data = 32'(dbg_addr_q);
    end else if (hit(rd_addr, RegDbgStatus)) begin
      rd_data = 32'({dbg_bus_error, dbg_refused, dbg_done, dbg_busy});
    end else if (hit(rd_addr, RegDbgData0)) begin
      rd_data = dbg_data[31:0];
    end else if (hit(rd_addr, RegDbgData1)) begin
      rd_data = dbg_data[63:32];
    end else if (hit(rd_addr, RegDbgData2)) begin
      rd_data = dbg_data[95:64];
    end else if (rd_addr[11:6] == RegPerfBase[11:6]) begin
      rd_data = perf_i[rd_addr[5:2]];
    end
  end

  // power manager view
  assign regs_busy_o = axil_busy || dbg_busy;
  assign desc_pending_o = (dring_prod_q != dring_cons_q) || fetch_busy || handed_q;

`ifndef SYNTHESIS
  a_port_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fetch_rd_valid && dbg_rd_valid));
  a_fetch_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_start |-> fetch_addr == {dring_base_hi_q, dring_base_lo_q, DescShift'(0)}
                                  + BusAddrBits'({dring_cons_q, DescShift'(0)}));
  a_cpl_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done_i |-> cpl_addr_q == {cring_base_hi_q, cring_base_lo_q, CplShift'(0)}
                                 + BusAddrBits'({cring_prod_q, CplShift'(0)}));
  a_fetch_dbg_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fetch_busy && dbg_busy));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> fetch_port_busy || dbg_busy);
  // jobs handed and not yet completed
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(job_take) - 2'(cpl_done_i);
    end
  end

  a_fetch_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_start |-> !status_i.bld_busy && !handed_q && !halted);
  a_two_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 2'd2);
  a_cring_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cring_free |-> ring_next(
      cring_prod_q, cring_size_q
  ) != cring_cons_q);
  a_cring_two_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cring_free && status_i.smp_busy |-> ring_after(cring_prod_q, cring_size_q) != cring_cons_q);
  a_cpl_for_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_done_i |-> in_flight_q != '0);
  a_serial_only_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && job_o.serial |-> job_o.status == StatusOk);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));
  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o |=> !abort_o);
  a_resume_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume_o |=> !resume_o);
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> !$isunknown(rd_data));
  a_quiet_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qstopped_i |-> !s_awready_o && !s_wready_o && !s_arready_o && !rd_req_valid_o);
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        job_ready_i,
        status_i.active,
        status_i.paused,
        status_i.bld_busy,
        status_i.smp_busy,
        cpl_done_i,
        rd_rsp_valid_i,
        rd_req_ready_i,
        fetch_block_i,
        qstopped_i,
        dbg_build_valid_i,
        dbg_max_valid_i
      }
  ));
`endif

endmodule
