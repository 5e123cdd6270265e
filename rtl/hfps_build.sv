module hfps_build
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type cmd_t = hfps_pkg::build_cmd_t,
    parameter type point_t = hfps_pkg::point_t,
    parameter type ptab_entry_t = hfps_pkg::ptab_entry_t,
    parameter type wr_req_t = hfps_pkg::wr_req_t,
    parameter type wr_dat_t = hfps_pkg::wr_dat_t,
    parameter type wr_rsp_t = hfps_pkg::wr_rsp_t,
    parameter type dbg_req_t = hfps_pkg::dbg_req_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      discard_i,
    output logic                                      clear_busy_o,
    input  logic        [      $clog2(CFG.banks)-1:0] bld_bank_i,
    input  logic        [      $clog2(CFG.banks)-1:0] smp_bank_i,
    input  logic                                      cmd_valid_i,
    output logic                                      cmd_ready_o,
    input  cmd_t                                      cmd_i,
    input  logic                                      pt_valid_i,
    output logic                                      pt_ready_o,
    input  point_t                                    pt_i,
    input  logic                                      in_done_i,
    output logic                                      done_o,
    output logic                                      fault_o,
    output status_e                                   status_o,
    output logic                                      start_found_o,
    output point_t                                    start_o,
    output logic                                      wr_req_valid_o,
    input  logic                                      wr_req_ready_i,
    output wr_req_t                                   wr_req_o,
    output logic                                      wr_dat_valid_o,
    input  logic                                      wr_dat_ready_i,
    output wr_dat_t                                   wr_dat_o,
    input  logic                                      wr_rsp_valid_i,
    input  wr_rsp_t                                   wr_rsp_i,
    input  logic                                      occ_re_i,
    input  logic        [CFG.cube_bits-BlockBits-1:0] occ_addr_i,
    output logic        [             BlockCubes-1:0] occ_rdata_o,
    input  logic                                      ptr_re_i,
    input  logic        [          CFG.cube_bits-1:0] ptr_addr_i,
    output logic        [      CFG.cube_ptr_bits-1:0] ptr_rdata_o,
    input  logic                                      ptab_re_i,
    input  logic        [      CFG.cube_ptr_bits-1:0] ptab_addr_i,
    output ptab_entry_t                               ptab_rdata_o,
    input  logic                                      next_re_i,
    input  logic        [          CFG.page_bits-1:0] next_addr_i,
    output logic        [          CFG.page_bits-1:0] next_rdata_o,
    input  logic                                      box_re_i,
    input  logic        [          CFG.page_bits-1:0] box_addr_i,
    output box_t                                      box_rdata_o,
    input  logic                                      dbg_req_valid_i,
    input  dbg_req_t                                  dbg_req_i,
    output logic                                      dbg_rsp_valid_o,
    output logic        [            DbgDataBits-1:0] dbg_rsp_o,
    output logic                                      busy_o
);

  localparam int unsigned CubeW = CFG.cube_bits;
  localparam int unsigned PtrW = CFG.cube_ptr_bits;
  localparam int unsigned PageW = CFG.page_bits;
  localparam int unsigned CubeLimit = 1 << PtrW;
  localparam int unsigned PageLimit = 1 << PageW;
  localparam int unsigned SlotW = $clog2(CFG.lanes);
  localparam int unsigned FillW = SlotW + 1;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned UsedBits = $clog2(QueueDepth + 1);
  localparam int unsigned PtrQueueDepth = 8;
  localparam int unsigned PtrQueueBits = $clog2(PtrQueueDepth + 1);
  localparam int unsigned StageBits = 3;

  typedef logic [CubeW-1:0] code_t;
  typedef logic [PtrW-1:0] cptr_t;
  typedef logic [PageW-1:0] pg_t;

  typedef struct packed {
    point_t             point;
    code_t              code;
    logic [BoxBits-1:0] off_x;
    logic [BoxBits-1:0] off_y;
    logic [BoxBits-1:0] off_z;
  } item_t;

  typedef enum logic [1:0] {
    StIdle,
    StRun
  } state_e;

  state_e                          state_q;
  logic                            running;
  logic                            idle;

  // command registers
  logic                            cmd_fire;
  logic        [     AddrBits-1:0] coord_base_q;
  logic        [     AddrBits-1:0] dist_base_q;
  logic        [      IdxBits-1:0] start_index_q;
  logic                            in_done_q;
  logic                            done_q;
  logic                            finish;
  logic                            fault_q;
  status_e                         status_q;
  logic                            start_found_q;
  point_t                          start_q;

  // stage 1, Morton code
  logic                            s1_valid_q;
  point_t                          s1_point_q;
  logic                            take;
  logic                            intake_open;
  logic                            advance;
  code_t                           code;
  logic        [      BoxBits-1:0] off_x;
  logic        [      BoxBits-1:0] off_y;
  logic        [      BoxBits-1:0] off_z;
  logic                            split_busy;

  // stage 2, occupancy read
  logic                            s2_valid_q;
  item_t                           s2_q;

  // stage 3, occupancy data
  logic                            s3_valid_q;
  item_t                           s3_q;
  logic                            s3_fw_word_q;
  logic        [   BlockCubes-1:0] s3_word;
  cptr_t                           s3_ptr;
  logic                            s3_queue_hit;
  cptr_t                           s3_queue_ptr;

  // stage 4, page-table read
  logic                            s4_valid_q;
  item_t                           s4_q;
  logic        [   BlockCubes-1:0] s4_word_q;
  cptr_t                           s4_ptr_q;
  logic                            s4_fw_cube_q;
  logic                            s4_fw_word_q;
  logic        [   BlockCubes-1:0] s4_word;
  logic                            s4_exists;
  cptr_t                           s4_ptr;

  // stage 5, page-table data
  logic                            s5_valid_q;
  item_t                           s5_q;
  logic        [   BlockCubes-1:0] s5_word_q;
  logic                            s5_exists_q;
  cptr_t                           s5_ptr_q;
  logic                            s5_fw_cube_q;
  logic                            s5_fw_word_q;
  logic        [   BlockCubes-1:0] s5_word;
  logic                            s5_exists;
  cptr_t                           s5_ptr;
  ptab_entry_t                     s5_entry;
  ptab_entry_t                     ptab_rdata;

  // stage 6, allocation and write
  logic                            s6_valid_q;
  item_t                           s6_q;
  logic        [   BlockCubes-1:0] s6_word_q;
  logic                            s6_exists_q;
  cptr_t                           s6_ptr_q;
  ptab_entry_t                     s6_entry_q;
  logic                            s6_fw_cube_q;
  logic                            s6_fw_word_q;
  logic        [   BlockCubes-1:0] s6_word;
  logic                            s6_exists;
  cptr_t                           s6_ptr;
  ptab_entry_t                     s6_entry;
  logic                            full_tail;
  logic                            want_cube;
  logic                            want_page;
  logic                            cube_overflow;
  logic                            page_overflow;
  logic                            commit;
  logic                            commit_data;
  ptab_entry_t                     new_entry;
  box_t                            point_box;
  box_t                            merged_box;
  logic        [        SlotW-1:0] slot;
  logic        [              5:0] bit_index;
  cptr_t                           s6_ptr_final;

  // stage 6 result, forwarded
  logic                            w_valid_q;
  logic                            w_new_cube_q;
  logic                            w_new_page_q;
  cptr_t                           w_ptr_q;
  logic        [   BlockCubes-1:0] w_word_q;
  ptab_entry_t                     w_entry_q;
  logic        [        SlotW-1:0] w_slot_q;
  point_t                          w_point_q;

  logic        [           PtrW:0] cube_count_q;
  logic        [          PageW:0] page_count_q;

  // pointer writes wait for a free cycle of the single-port table
  logic        [PtrQueueDepth-1:0] ptrq_valid;
  code_t                           ptrq_code_q   [PtrQueueDepth];
  cptr_t                           ptrq_ptr_q    [PtrQueueDepth];
  logic        [ PtrQueueBits-1:0] ptrq_count_q;
  logic        [PtrQueueDepth-1:0] ptrq_fill_q;
  logic        [PtrQueueDepth-1:0] ptrq_tail;
  logic                            ptrq_push;
  logic                            ptrq_pop;

  // table control
  logic                            clear_busy;
  logic                            tables_busy;
  logic        [   BlockCubes-1:0] occ_rdata;
  logic                            occ_write;
  logic        [   BlockCubes-1:0] occ_wdata;
  logic                            ptr_ce;
  logic                            ptr_we;
  code_t                           ptr_addr;
  cptr_t                           ptr_rdata;
  logic                            next_write;

  // write queues
  logic                            write_open;
  logic        [     UsedBits-1:0] coord_used;
  logic        [     UsedBits-1:0] dist_used;
  logic                            write_idle;
  logic                            write_busy;
  logic        [    StageBits-1:0] in_flight;

  assign running = (state_q == StRun);
  assign idle = (state_q == StIdle);

  // command and phase
  assign cmd_ready_o = discard_i || (idle && !done_q && !clear_busy);
  assign cmd_fire = cmd_valid_i && cmd_ready_o && !discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      in_done_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      done_q <= finish;
      if (clear_i || discard_i) begin
        state_q   <= StIdle;
        in_done_q <= 1'b0;
      end else if (cmd_fire) begin
        state_q   <= StRun;
        in_done_q <= 1'b0;
      end else if (finish) begin
        state_q <= StIdle;
      end else if (running && in_done_i) begin
        in_done_q <= 1'b1;
      end
    end
  end

  assign clear_busy_o = clear_busy;
  assign done_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coord_base_q  <= '0;
      dist_base_q   <= '0;
      start_index_q <= '0;
    end else if (cmd_fire) begin
      coord_base_q  <= cmd_i.page_coord_addr;
      dist_base_q   <= cmd_i.page_dist_addr;
      start_index_q <= cmd_i.start;
    end
  end

  // intake, throttled by write queues
  assign in_flight = StageBits'(s1_valid_q) + StageBits'(s2_valid_q) + StageBits'(s3_valid_q)
                     + StageBits'(s4_valid_q) + StageBits'(s5_valid_q) + StageBits'(s6_valid_q)
                     + StageBits'(w_valid_q);
  assign advance = s1_valid_q && ((ptrq_count_q == '0) || ((ptrq_count_q == PtrQueueBits'(1))
                                                           && !s2_valid_q));
  assign intake_open = running && !split_busy && !in_done_q && (!s1_valid_q || advance)
                     && (32'(coord_used) + 32'(in_flight) + 32'(write_open) + 1 < QueueDepth)
                     && (32'(dist_used) + 32'(in_flight) + 1 < QueueDepth);
  assign pt_ready_o = discard_i || intake_open;
  assign take = pt_valid_i && intake_open && !discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i || discard_i) begin
      s1_valid_q <= 1'b0;
    end else if (take) begin
      s1_valid_q <= 1'b1;
    end else if (advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_point_q <= pt_i;
    end
  end

  // the start point is copied while it is offered, not only when it is taken, which
  // keeps discard off the enable of the copy. An offered point stays stable until it
  // is taken, and only the found flag waits for the handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_found_q <= 1'b0;
    end else if (cmd_fire || clear_i) begin
      start_found_q <= 1'b0;
    end else if (take && (pt_i.index == start_index_q)) begin
      start_found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (cmd_fire) begin
      start_q <= '0;
    end else if (running && !start_found_q && pt_valid_i && (pt_i.index == start_index_q)) begin
      start_q <= pt_i;
    end
  end

  assign start_found_o = start_found_q;
  assign start_o = start_q;

  hfps_build_morton #(
      .CUBE_BITS(CubeW)
  ) u_morton (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (cmd_fire),
      .split_i   (cmd_i.split),
      .pos_i     (s1_point_q.pos),
      .code_o    (code),
      .offset_x_o(off_x),
      .offset_y_o(off_y),
      .offset_z_o(off_z),
      .busy_o    (split_busy)
  );

  // pipeline valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else if (clear_i || discard_i) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= advance;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  // each forwarding flag is set a cycle early by comparing the point with the one in stage 6.
  // The stage that uses it then only selects the registered result, and no compare follows a
  // table read.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s2_q.point <= s1_point_q;
      s2_q.code  <= code;
      s2_q.off_x <= off_x;
      s2_q.off_y <= off_y;
      s2_q.off_z <= off_z;
    end
    if (s2_valid_q) begin
      s3_q         <= s2_q;
      s3_fw_word_q <= s6_valid_q && (s6_q.code[CubeW-1:BlockBits] == s2_q.code[CubeW-1:BlockBits]);
    end
  end

  // stage 3 bitmap and pointer
  always_comb begin
    s3_queue_hit = 1'b0;
    s3_queue_ptr = '0;
    for (int i = 0; i < PtrQueueDepth; i++) begin
      if (ptrq_valid[i] && (ptrq_code_q[i] == s3_q.code)) begin
        s3_queue_hit = 1'b1;
        s3_queue_ptr = ptrq_ptr_q[i];
      end
    end
  end

  assign s3_word = occ_rdata | ((s3_fw_word_q && w_new_cube_q) ? w_word_q : '0);
  assign s3_ptr  = s3_queue_hit ? s3_queue_ptr : ptr_rdata;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q         <= s3_q;
      s4_word_q    <= s3_word;
      s4_ptr_q     <= s3_ptr;
      s4_fw_cube_q <= s6_valid_q && (s6_q.code == s3_q.code);
      s4_fw_word_q <= s6_valid_q && (s6_q.code[CubeW-1:BlockBits] == s3_q.code[CubeW-1:BlockBits]);
    end
  end

  // stage 4 existence bit
  assign s4_word   = s4_word_q | ((s4_fw_word_q && w_new_cube_q) ? w_word_q : '0);
  assign s4_exists = s4_word[s4_q.code[BlockBits-1:0]];
  assign s4_ptr    = (s4_fw_cube_q && w_new_cube_q) ? w_ptr_q : s4_ptr_q;

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_q         <= s4_q;
      s5_word_q    <= s4_word;
      s5_exists_q  <= s4_exists;
      s5_ptr_q     <= s4_ptr;
      s5_fw_cube_q <= s6_valid_q && (s6_q.code == s4_q.code);
      s5_fw_word_q <= s6_valid_q && (s6_q.code[CubeW-1:BlockBits] == s4_q.code[CubeW-1:BlockBits]);
    end
  end

  // stage 5 page-table entry
  // the entry is registered before use because its tail addresses the next-page and box tables
  assign s5_word   = s5_word_q | ((s5_fw_word_q && w_new_cube_q) ? w_word_q : '0);
  assign s5_exists = s5_exists_q || (s5_fw_cube_q && w_new_cube_q);
  assign s5_ptr    = (s5_fw_cube_q && w_new_cube_q) ? w_ptr_q : s5_ptr_q;
  assign s5_entry  = (s5_fw_cube_q && w_valid_q) ? w_entry_q : ptab_rdata;

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_q         <= s5_q;
      s6_word_q    <= s5_word;
      s6_exists_q  <= s5_exists;
      s6_ptr_q     <= s5_ptr;
      s6_entry_q   <= s5_entry;
      s6_fw_cube_q <= s6_valid_q && (s6_q.code == s5_q.code);
      s6_fw_word_q <= s6_valid_q && (s6_q.code[CubeW-1:BlockBits] == s5_q.code[CubeW-1:BlockBits]);
    end
  end

  // stage 6 forwarding
  assign s6_word   = s6_word_q | ((s6_fw_word_q && w_new_cube_q) ? w_word_q : '0);
  assign s6_exists = s6_exists_q || (s6_fw_cube_q && w_new_cube_q);
  assign s6_ptr    = (s6_fw_cube_q && w_new_cube_q) ? w_ptr_q : s6_ptr_q;
  assign s6_entry  = (s6_fw_cube_q && w_valid_q) ? w_entry_q : s6_entry_q;

  assign full_tail = (s6_entry.fill == FillW'(CFG.lanes));
  assign want_cube = !s6_exists;
  assign want_page = want_cube || full_tail;
  assign cube_overflow = want_cube && (cube_count_q == (PtrW + 1)'(CubeLimit));
  assign page_overflow = want_page && !cube_overflow && (page_count_q == (PageW + 1)'(PageLimit));
  assign commit_data = s6_valid_q && !fault_q && !cube_overflow && !page_overflow;
  assign commit = commit_data && !discard_i;
  assign bit_index = s6_q.code[BlockBits-1:0];

  assign s6_ptr_final = want_cube ? cptr_t'(cube_count_q) : s6_ptr;

  assign point_box.xmin = s6_q.off_x;
  assign point_box.xmax = s6_q.off_x;
  assign point_box.ymin = s6_q.off_y;
  assign point_box.ymax = s6_q.off_y;
  assign point_box.zmin = s6_q.off_z;
  assign point_box.zmax = s6_q.off_z;

  always_comb begin
    merged_box = s6_entry.box;
    if (s6_q.off_x < merged_box.xmin) merged_box.xmin = s6_q.off_x;
    if (s6_q.off_x > merged_box.xmax) merged_box.xmax = s6_q.off_x;
    if (s6_q.off_y < merged_box.ymin) merged_box.ymin = s6_q.off_y;
    if (s6_q.off_y > merged_box.ymax) merged_box.ymax = s6_q.off_y;
    if (s6_q.off_z < merged_box.zmin) merged_box.zmin = s6_q.off_z;
    if (s6_q.off_z > merged_box.zmax) merged_box.zmax = s6_q.off_z;
  end

  always_comb begin
    new_entry = s6_entry;
    slot      = '0;
    if (want_cube) begin
      new_entry.head = pg_t'(page_count_q);
      new_entry.tail = pg_t'(page_count_q);
      new_entry.fill = FillW'(1);
      new_entry.box  = point_box;
    end else if (full_tail) begin
      new_entry.tail = pg_t'(page_count_q);
      new_entry.fill = FillW'(1);
      new_entry.box  = point_box;
    end else begin
      slot           = SlotW'(s6_entry.fill);
      new_entry.fill = s6_entry.fill + 1'b1;
      new_entry.box  = merged_box;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cube_count_q <= '0;
      page_count_q <= '0;
      fault_q      <= 1'b0;
      status_q     <= StatusOk;
      w_valid_q    <= 1'b0;
      w_new_cube_q <= 1'b0;
      w_new_page_q <= 1'b0;
    end else if (clear_i || cmd_fire) begin
      cube_count_q <= '0;
      page_count_q <= '0;
      fault_q      <= 1'b0;
      status_q     <= StatusOk;
      w_valid_q    <= 1'b0;
      w_new_cube_q <= 1'b0;
      w_new_page_q <= 1'b0;
    end else begin
      w_valid_q    <= commit;
      w_new_cube_q <= commit && want_cube;
      w_new_page_q <= commit && want_page;
      if (commit && want_cube) begin
        cube_count_q <= cube_count_q + 1'b1;
      end
      if (commit && want_page) begin
        page_count_q <= page_count_q + 1'b1;
      end
      if (s6_valid_q && !fault_q && !discard_i && (cube_overflow || page_overflow)) begin
        fault_q  <= 1'b1;
        status_q <= cube_overflow ? StatusCubeOverflow : StatusPageOverflow;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      w_ptr_q   <= s6_ptr_final;
      w_word_q  <= s6_word | (64'd1 << bit_index);
      w_entry_q <= new_entry;
      w_slot_q  <= slot;
      w_point_q <= s6_q.point;
    end
  end

  assign fault_o   = fault_q;
  assign status_o  = status_q;

  // pointer write queue; discard empties it, so its push leaves discard out of the wide enables
  assign ptrq_push = commit_data && want_cube;
  assign ptrq_pop  = (ptrq_count_q != '0) && !s2_valid_q && running;

  // the fill is also kept as a thermometer, from which the entry a push lands in is
  // found without subtracting the pop from the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptrq_count_q <= '0;
      ptrq_fill_q  <= '0;
    end else if (clear_i || cmd_fire || discard_i) begin
      ptrq_count_q <= '0;
      ptrq_fill_q  <= '0;
    end else begin
      ptrq_count_q <= ptrq_count_q + PtrQueueBits'(ptrq_push) - PtrQueueBits'(ptrq_pop);
      if (ptrq_push && !ptrq_pop) begin
        ptrq_fill_q <= {ptrq_fill_q[PtrQueueDepth-2:0], 1'b1};
      end else if (ptrq_pop && !ptrq_push) begin
        ptrq_fill_q <= ptrq_fill_q >> 1;
      end
    end
  end

  for (genvar i = 0; i < PtrQueueDepth; i++) begin : g_ptrq
    logic last;
    logic next_free;
    assign last = ptrq_fill_q[i] && ((i == PtrQueueDepth - 1) || !ptrq_fill_q[(i+1)%PtrQueueDepth]);
    assign next_free = !ptrq_fill_q[i] && ((i == 0) || ptrq_fill_q[(i+PtrQueueDepth-1)%PtrQueueDepth]);
    assign ptrq_tail[i] = ptrq_pop ? last : next_free;
    assign ptrq_valid[i] = ptrq_fill_q[i];
  end

  // oldest entry first
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PtrQueueDepth; i++) begin
      if (ptrq_push && ptrq_tail[i]) begin
        ptrq_code_q[i] <= s6_q.code;
        ptrq_ptr_q[i]  <= cptr_t'(cube_count_q);
      end else if (ptrq_pop && (i < PtrQueueDepth - 1)) begin
        ptrq_code_q[i] <= ptrq_code_q[(i+1)%PtrQueueDepth];
        ptrq_ptr_q[i]  <= ptrq_ptr_q[(i+1)%PtrQueueDepth];
      end
    end
  end

  // tables, shared when idle
  assign occ_write  = commit && want_cube;
  assign occ_wdata  = s6_word | (64'd1 << bit_index);
  assign next_write = commit && !want_cube && full_tail;

  always_comb begin
    ptr_ce   = 1'b0;
    ptr_we   = 1'b0;
    ptr_addr = s2_q.code;
    if (s2_valid_q) begin
      ptr_ce = 1'b1;
    end else if (ptrq_pop) begin
      ptr_ce   = 1'b1;
      ptr_we   = 1'b1;
      ptr_addr = ptrq_code_q[0];
    end
  end

  hfps_build_tables #(
      .BANKS       (CFG.banks),
      .CUBE_BITS   (CubeW),
      .PTR_BITS    (PtrW),
      .PAGE_BITS   (PageW),
      .ptab_entry_t(ptab_entry_t),
      .dbg_req_t   (dbg_req_t)
  ) u_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .clear_busy_o    (clear_busy),
      .run_i           (running),
      .busy_o          (tables_busy),
      .bld_bank_i      (bld_bank_i),
      .smp_bank_i      (smp_bank_i),
      .bld_occ_re_i    (s2_valid_q),
      .bld_occ_raddr_i (s2_q.code[CubeW-1:BlockBits]),
      .bld_occ_rdata_o (occ_rdata),
      .bld_occ_we_i    (occ_write),
      .bld_occ_waddr_i (s6_q.code[CubeW-1:BlockBits]),
      .bld_occ_wdata_i (occ_wdata),
      .bld_ptr_ce_i    (ptr_ce),
      .bld_ptr_we_i    (ptr_we),
      .bld_ptr_addr_i  (ptr_addr),
      .bld_ptr_wdata_i (ptrq_ptr_q[0]),
      .bld_ptr_rdata_o (ptr_rdata),
      .bld_ptab_re_i   (s4_valid_q && s4_exists),
      .bld_ptab_raddr_i(s4_ptr),
      .bld_ptab_rdata_o(ptab_rdata),
      .bld_ptab_we_i   (commit),
      .bld_ptab_waddr_i(s6_ptr_final),
      .bld_ptab_wdata_i(new_entry),
      .bld_next_we_i   (next_write),
      .bld_next_addr_i (s6_entry.tail),
      .bld_next_wdata_i(pg_t'(page_count_q)),
      .bld_box_we_i    (commit),
      .bld_box_addr_i  (new_entry.tail),
      .bld_box_wdata_i (new_entry.box),
      .occ_re_i        (occ_re_i),
      .occ_addr_i      (occ_addr_i),
      .occ_rdata_o     (occ_rdata_o),
      .ptr_re_i        (ptr_re_i),
      .ptr_addr_i      (ptr_addr_i),
      .ptr_rdata_o     (ptr_rdata_o),
      .ptab_re_i       (ptab_re_i),
      .ptab_addr_i     (ptab_addr_i),
      .ptab_rdata_o    (ptab_rdata_o),
      .next_re_i       (next_re_i),
      .next_addr_i     (next_addr_i),
      .next_rdata_o    (next_rdata_o),
      .box_re_i        (box_re_i),
      .box_addr_i      (box_addr_i),
      .box_rdata_o     (box_rdata_o),
      .dbg_req_valid_i (dbg_req_valid_i),
      .dbg_req_i       (dbg_req_i),
      .dbg_rsp_valid_o (dbg_rsp_valid_o),
      .dbg_rsp_o       (dbg_rsp_o)
  );

  // memory writes
  hfps_build_write #(
      .ADDR_BITS  (AddrBits),
      .DATA_BITS  (CFG.data_bits),
      .LID_BITS   (CFG.lid_bits),
      .PAGE_BITS  (PageW),
      .SLOT_BITS  (SlotW),
      .QUEUE_DEPTH(QueueDepth),
      .point_t    (point_t),
      .wr_req_t   (wr_req_t),
      .wr_dat_t   (wr_dat_t),
      .wr_rsp_t   (wr_rsp_t)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (clear_i),
      .discard_i     (discard_i),
      .coord_base_i  (coord_base_q),
      .dist_base_i   (dist_base_q),
      .slot_valid_i  (w_valid_q),
      .slot_page_i   (w_entry_q.tail),
      .slot_index_i  (w_slot_q),
      .slot_point_i  (w_point_q),
      .page_new_i    (w_new_page_q),
      .open_o        (write_open),
      .coord_used_o  (coord_used),
      .dist_used_o   (dist_used),
      .idle_o        (write_idle),
      .busy_o        (write_busy),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o),
      .wr_dat_valid_o(wr_dat_valid_o),
      .wr_dat_ready_i(wr_dat_ready_i),
      .wr_dat_o      (wr_dat_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i      (wr_rsp_i)
  );

  // done condition
  assign finish = running && in_done_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q
                  && !s5_valid_q && !s6_valid_q && !w_valid_q && write_idle && (ptrq_count_q == '0)
                  && !discard_i;

  assign busy_o = !idle || done_q || write_busy || tables_busy;

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_no_double_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit && want_cube |-> !s6_word[bit_index]);
  a_cube_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cube_count_q <= (PtrW + 1)'(CubeLimit));
  a_page_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_count_q <= (PageW + 1)'(PageLimit));
  a_pages_cover_cubes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(page_count_q) >= 32'(cube_count_q));
  a_fill_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit && !want_cube |-> (s6_entry.fill != '0) && (s6_entry.fill <= FillW'(CFG.lanes)));
  a_entry_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !$isunknown(
      {new_entry, s6_ptr_final}
  ));
  a_entry_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s5_valid_q && s5_exists && !(s5_fw_cube_q && w_valid_q) |-> $past(
      s4_valid_q && s4_exists
  ));
  a_tail_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_write |-> 32'(s6_entry.tail) < 32'(page_count_q));
  a_ptrq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptrq_push && !discard_i |-> (ptrq_count_q < PtrQueueBits'(PtrQueueDepth)) || ptrq_pop);
  a_ptrq_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptrq_fill_q == PtrQueueDepth'((1 << ptrq_count_q) - 1));
  a_ptrq_single_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> $onehot0(ptrq_hits()));
  a_queue_hit_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && s3_queue_hit |-> s3_word[s3_q.code[BlockBits-1:0]]);
  a_pt_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pt_valid_i |-> !$isunknown(pt_i));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
  a_drained_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    discard_i && !busy_o |=> !wr_req_valid_o && !wr_dat_valid_o);
  a_split_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire |=> !s1_valid_q [* 2]);
  a_fault_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o && !clear_i && !cmd_fire |=> fault_o);

  // bank selects
  a_cube_read_other_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (running || clear_busy) && (occ_re_i || ptr_re_i || ptab_re_i || next_re_i || box_re_i)
    |-> smp_bank_i != bld_bank_i);
  a_dbg_read_other_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (running || clear_busy) && dbg_req_valid_i
    && (dbg_req_i.table_sel inside {DbgOccBitmap, DbgOccPointer, DbgPageTable, DbgNextPage,
                                    DbgPageBox})
    |-> smp_bank_i != bld_bank_i);
  a_bld_bank_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !idle || clear_busy |-> $stable(bld_bank_i));
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [PtrQueueDepth-1:0] ptrq_hits();
    for (int i = 0; i < PtrQueueDepth; i++) begin
      ptrq_hits[i] = ptrq_valid[i] && (ptrq_code_q[i] == s3_q.code);
    end
  endfunction
`endif

endmodule
