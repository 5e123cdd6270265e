module hfps_pcache
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter cfg_t CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type  cmd_t      = hfps_pkg::cache_cmd_t,
    parameter type  page_req_t = hfps_pkg::page_req_t,
    parameter type  page_dlv_t = hfps_pkg::page_dlv_t,
    parameter type  page_ret_t = hfps_pkg::page_ret_t,
    parameter type  rd_req_t   = hfps_pkg::rd_req_t,
    parameter type  rd_rsp_t   = hfps_pkg::rd_rsp_t,
    parameter type  wr_req_t   = hfps_pkg::wr_req_t,
    parameter type  wr_dat_t   = hfps_pkg::wr_dat_t,
    parameter type  wr_rsp_t   = hfps_pkg::wr_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  logic discard_i,
    output logic clear_busy_o,

    input  logic cmd_valid_i,
    input  cmd_t cmd_i,
    input  logic flush_i,
    input  logic drop_i,
    output logic idle_o,

    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  page_req_t req_i,
    output logic      dlv_valid_o,
    input  logic      dlv_ready_i,
    output page_dlv_t dlv_o,
    input  logic      ret_valid_i,
    output logic      ret_ready_o,
    input  page_ret_t ret_i,

    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    output logic    rd_rsp_ready_o,
    input  rd_rsp_t rd_rsp_i,
    output logic    wr_req_valid_o,
    input  logic    wr_req_ready_i,
    output wr_req_t wr_req_o,
    output logic    wr_dat_valid_o,
    input  logic    wr_dat_ready_i,
    output wr_dat_t wr_dat_o,
    input  logic    wr_rsp_valid_i,
    input  wr_rsp_t wr_rsp_i,

    output logic hit_o,
    output logic miss_o,
    output logic busy_o
);

  localparam int unsigned Lines = CFG.cache_lines;
  localparam int unsigned LineIdBits = $clog2(CFG.cache_lines);
  localparam int unsigned Wbs = 16;
  localparam int unsigned Waiters = 32;
  localparam int unsigned RecordBits = 8 * PageDistBytes;

  typedef struct packed {
    tag_t                  tag;
    logic [LineIdBits-1:0] line;
    page_t                 page;
    mask_t                 mask;
  } pending_t;

  // clear and discard are registered on entry to keep the ports off the wide logic, so the cache
  // clears a cycle after the pulse and raises clear_busy_o for that cycle, in which it takes and
  // offers nothing. The discard port itself reaches only the request ready and the two memory
  // request registers, so that no burst starts in the second cycle of a discard.
  logic clear_q;
  logic discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q   <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      clear_q   <= clear_i;
      discard_q <= discard_i;
    end
  end

  // command registers. The burst addresses add the page below HighShift only, and take the high
  // bits of the region plus one from a register when that sum carries.
  localparam int unsigned HighShift = $clog2(PageCoordBytes) + PageBits;

  mode_e                          mode_q;
  logic  [          AddrBits-1:0] coord_base_q;
  logic  [          AddrBits-1:0] dist_base_q;
  logic  [AddrBits-HighShift-1:0] coord_high_next_q;
  logic  [AddrBits-HighShift-1:0] dist_high_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q            <= ModeFps;
      coord_base_q      <= '0;
      dist_base_q       <= '0;
      coord_high_next_q <= (AddrBits - HighShift)'(1);
      dist_high_next_q  <= (AddrBits - HighShift)'(1);
    end else if (cmd_valid_i) begin
      mode_q            <= cmd_i.mode;
      coord_base_q      <= cmd_i.page_coord_addr;
      dist_base_q       <= cmd_i.page_dist_addr;
      coord_high_next_q <= cmd_i.page_coord_addr[AddrBits-1:HighShift] + 1'b1;
      dist_high_next_q  <= cmd_i.page_dist_addr[AddrBits-1:HighShift] + 1'b1;
    end
  end

  // line table
  logic      [     Lines-1:0] line_valid_q;
  logic      [     Lines-1:0] line_filling_q;
  logic      [     Lines-1:0] line_dirty_q;
  logic      [     Lines-1:0] line_copying_q;
  page_t     [     Lines-1:0] line_page_q;
  logic      [     Lines-1:0] pinned;
  logic      [     Lines-1:0] pin_full;

  // lookup stage
  logic                       head_valid;
  logic                       act_valid_q;
  page_req_t                  act_q;
  logic                       act_found_q;
  logic      [LineIdBits-1:0] look_line;
  logic      [     Lines-1:0] act_onehot_q;
  logic      [     Lines-1:0] act_claim_q;
  logic                       look_done;
  logic                       look_hit;
  logic                       look_join;
  logic                       look_miss;
  logic                       miss_alloc;
  logic                       victim_valid;
  logic      [LineIdBits-1:0] victim;
  logic      [     Lines-1:0] victim_onehot;
  logic                       victim_dirty;
  logic      [     Lines-1:0] alloc_onehot;
  logic                       look_req_ready;

  // miss handlers
  logic                       mshr_free;
  logic                       waiter_free;
  logic                       wb_ready;
  logic                       wb_free;
  logic                       hit_fifo_ready;
  logic                       miss_wb;
  logic      [       Wbs-1:0] wb_match;
  logic      [       Wbs-1:0] wb_done;

  hfps_pcache_lookup #(
      .CFG       (CFG),
      .page_req_t(page_req_t)
  ) u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_q),
      .discard_i      (discard_q),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (look_req_ready),
      .req_i          (req_i),
      .head_valid_o   (head_valid),
      .line_valid_i   (line_valid_q),
      .line_filling_i (line_filling_q),
      .line_page_i    (line_page_q),
      .pin_full_i     (pin_full),
      .alloc_onehot_i (alloc_onehot),
      .victim_valid_i (victim_valid),
      .victim_i       (victim),
      .victim_onehot_i(victim_onehot),
      .victim_dirty_i (victim_dirty),
      .mshr_free_i    (mshr_free),
      .waiter_free_i  (waiter_free),
      .hit_ready_i    (hit_fifo_ready),
      .wb_free_i      (wb_free),
      .act_valid_o    (act_valid_q),
      .act_o          (act_q),
      .act_found_o    (act_found_q),
      .act_line_o     (look_line),
      .act_onehot_o   (act_onehot_q),
      .act_claim_o    (act_claim_q),
      .done_o         (look_done),
      .hit_o          (look_hit),
      .join_o         (look_join),
      .miss_o         (look_miss),
      .alloc_o        (miss_alloc)
  );

  assign req_ready_o = (look_req_ready || discard_i) && !clear_q;
  assign miss_wb     = miss_alloc && victim_dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o  <= 1'b0;
      miss_o <= 1'b0;
    end else begin
      hit_o  <= look_done && look_hit && !clear_q;
      miss_o <= look_done && !look_hit && !clear_q;
    end
  end

  // flush control
  logic                  flush_q;
  logic [     Lines-1:0] flush_pool;
  logic [LineIdBits-1:0] flush_line_q;
  logic [     Lines-1:0] flush_onehot;
  logic                  flush_alloc;

  hfps_pcache_flush #(
      .CFG(CFG)
  ) u_flush (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_q),
      .discard_i (discard_q),
      .start_i   (flush_i),
      .valid_i   (line_valid_q),
      .dirty_i   (line_dirty_q),
      .filling_i (line_filling_q),
      .copying_i (line_copying_q),
      .wb_ready_i(wb_ready),
      .active_o  (flush_q),
      .pool_o    (flush_pool),
      .line_o    (flush_line_q),
      .onehot_o  (flush_onehot),
      .alloc_o   (flush_alloc)
  );

  // the line table takes the allocation from its own line's dirty bit rather than from
  // victim_dirty, which spares that register a fanout of 64
  logic miss_ready;

  assign miss_ready = act_valid_q && !discard_q && look_miss && mshr_free && waiter_free;
  assign wb_free    = wb_ready && !flush_q;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      alloc_onehot[l] = miss_ready && victim_onehot[l]
          && (!(line_valid_q[l] && line_dirty_q[l]) || wb_free);
    end
  end

  // the victim is kept until a miss takes it or a hit, join or flush claims its line. The next
  // one is searched meanwhile among the other lines, leaving out the line of a hit or join in the
  // action stage and every line a running flush may take, so that only registers reach the search.
  logic [Lines-1:0] claimed;
  logic [Lines-1:0] replaceable;
  logic             victim_lost;
  logic             victim_keep;

  assign victim_lost = (act_valid_q && act_found_q && look_line == victim)
      || (flush_q && (flush_pool & victim_onehot) != '0);
  assign victim_keep = victim_valid && !miss_alloc && !victim_lost;

  always_comb begin
    claimed = (flush_q ? flush_pool : '0) | act_claim_q | victim_onehot;
    for (int l = 0; l < Lines; l++) begin
      replaceable[l] = !line_filling_q[l] && !pinned[l] && !line_copying_q[l] && !claimed[l];
    end
  end

  hfps_pcache_victim #(
      .CFG(CFG)
  ) u_victim (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_i(replaceable),
      .valid_i(line_valid_q),
      .dirty_i(line_dirty_q),
      .keep_i(victim_keep),
      .taken_i(miss_alloc),
      .clean_i(clear_q || drop_i),
      .valid_o(victim_valid),
      .line_o(victim),
      .onehot_o(victim_onehot),
      .dirty_o(victim_dirty)
  );

  // fill writes
  logic                  fill_we;
  logic [LineIdBits-1:0] fill_line;
  logic                  fill_dist;
  logic [           1:0] fill_beat;
  logic [  DataBits-1:0] fill_data;
  logic                  done_valid;
  logic [LineIdBits-1:0] done_line;
  logic                  mshr_busy;
  logic                  mshr_bus_busy;
  logic                  copy_valid;
  logic [LineIdBits-1:0] copy_line;

  hfps_pcache_mshr #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .WBS     (Wbs)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_q),
      .discard_i        (discard_i),
      .coord_base_i     (coord_base_q),
      .dist_base_i      (dist_base_q),
      .coord_high_next_i(coord_high_next_q),
      .dist_high_next_i (dist_high_next_q),
      .free_o           (mshr_free),
      .alloc_valid_i    (miss_alloc),
      .alloc_line_i     (victim),
      .alloc_page_i     (act_q.page),
      .alloc_dist_i     (mode_q == ModeFps),
      .alloc_wait_wb_i  (wb_match),
      .alloc_wait_copy_i(victim_dirty),
      .copy_valid_i     (copy_valid),
      .copy_line_i      (copy_line),
      .wb_done_i        (wb_done),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (rd_req_o),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_ready_o   (rd_rsp_ready_o),
      .rd_rsp_i         (rd_rsp_i),
      .fill_we_o        (fill_we),
      .fill_line_o      (fill_line),
      .fill_dist_o      (fill_dist),
      .fill_beat_o      (fill_beat),
      .fill_data_o      (fill_data),
      .done_valid_o     (done_valid),
      .done_line_o      (done_line),
      .busy_o           (mshr_busy),
      .bus_busy_o       (mshr_bus_busy)
  );

  // write-back path
  logic                   wb_alloc;
  page_t                  wb_page;
  logic  [LineIdBits-1:0] wb_line;
  logic  [RecordBits-1:0] dist_rdata_all;
  logic                   wb_busy;
  logic                   wb_bus_busy;

  assign wb_alloc = miss_wb || flush_alloc;
  // a miss takes no dirty victim during a flush, so the write-back page select follows flush_q
  assign wb_page  = flush_q ? line_page_q[flush_line_q] : line_page_q[victim];
  assign wb_line  = flush_q ? flush_line_q : victim;

  hfps_pcache_wb #(
      .CFG     (CFG),
      .wr_req_t(wr_req_t),
      .wr_dat_t(wr_dat_t),
      .wr_rsp_t(wr_rsp_t),
      .WBS     (Wbs)
  ) u_wb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_q),
      .discard_i       (discard_i),
      .dist_base_i     (dist_base_q),
      .dist_high_next_i(dist_high_next_q),
      .alloc_ready_o   (wb_ready),
      .alloc_valid_i   (wb_alloc),
      .alloc_page_i    (wb_page),
      .alloc_line_i    (wb_line),
      .match_page_i    (act_q.page),
      .match_o         (wb_match),
      .done_o          (wb_done),
      .copy_valid_o    (copy_valid),
      .copy_line_o     (copy_line),
      .copy_data_i     (dist_rdata_all),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_dat_valid_o  (wr_dat_valid_o),
      .wr_dat_ready_i  (wr_dat_ready_i),
      .wr_dat_o        (wr_dat_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_i        (wr_rsp_i),
      .busy_o          (wb_busy),
      .bus_busy_o      (wb_bus_busy)
  );

  // ret stage
  logic      ret_valid_q;
  page_ret_t ret_q;
  logic      ret_apply;
  logic      ret_write;
  logic      ret_open;

  // the port is refused in the cycle of the registered clear, which also empties the stage
  assign ret_apply   = ret_valid_q && !(fill_we && fill_dist);
  assign ret_write   = ret_apply && ret_q.write && !discard_q;
  assign ret_open    = !ret_valid_q || ret_apply;
  assign ret_ready_o = ret_open && !clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else if (clear_q) begin
      ret_valid_q <= 1'b0;
    end else if (ret_open) begin
      ret_valid_q <= ret_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_open && ret_valid_i) begin
      ret_q <= ret_i;
    end
  end

  // hits and waiters
  logic     hit_push;
  pending_t hit_entry;
  logic     waiter_push;
  pending_t waiter_entry;
  logic     waiter_ready;

  assign hit_push          = look_done && look_hit;
  assign hit_entry.tag     = act_q.tag;
  assign hit_entry.line    = look_line;
  assign hit_entry.page    = act_q.page;
  assign hit_entry.mask    = act_q.mask;

  assign waiter_push       = look_done && !look_hit;
  assign waiter_entry.tag  = act_q.tag;
  assign waiter_entry.line = look_miss ? victim : look_line;
  assign waiter_entry.page = act_q.page;
  assign waiter_entry.mask = act_q.mask;

  // a join whose fill ends in this cycle is ready at once
  assign waiter_ready      = look_join && done_valid && done_line == look_line;

  // delivery path
  logic                    read;
  logic                    bank_read;
  logic   [LineIdBits-1:0] read_line;
  page_t                   read_page;
  point_t [     Lanes-1:0] read_slot_data;
  dist_t  [     Lanes-1:0] read_dval;
  logic                    ret_pending;
  logic                    ret_pending_next;
  logic                    ret_load;
  logic                    deliver_busy;
  logic                    deliver_bus_busy;

  assign ret_pending      = ret_valid_q && ret_q.write;
  assign ret_load         = ret_open && ret_valid_i;
  assign ret_pending_next = ret_open ? (ret_valid_i && ret_i.write) : ret_pending;

  hfps_pcache_deliver #(
      .CFG       (CFG),
      .page_dlv_t(page_dlv_t),
      .pending_t (pending_t),
      .WAITERS   (Waiters)
  ) u_deliver (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_q),
      .discard_i         (discard_q),
      .hit_push_i        (hit_push),
      .hit_entry_i       (hit_entry),
      .hit_ready_o       (hit_fifo_ready),
      .waiter_push_i     (waiter_push),
      .waiter_entry_i    (waiter_entry),
      .waiter_ready_i    (waiter_ready),
      .waiter_free_o     (waiter_free),
      .done_valid_i      (done_valid),
      .done_line_i       (done_line),
      .ret_load_i        (ret_load),
      .ret_next_line_i   (ret_i.line),
      .ret_pending_i     (ret_pending),
      .ret_pending_next_i(ret_pending_next),
      .ret_line_i        (ret_q.line),
      .copy_i            (copy_valid),
      .read_o            (read),
      .bank_read_o       (bank_read),
      .read_line_o       (read_line),
      .read_page_o       (read_page),
      .slot_i            (read_slot_data),
      .dval_i            (read_dval),
      .dlv_valid_o       (dlv_valid_o),
      .dlv_ready_i       (dlv_ready_i),
      .dlv_o             (dlv_o),
      .busy_o            (deliver_busy),
      .bus_busy_o        (deliver_bus_busy)
  );

  // line banks
  hfps_pcache_banks #(
      .CFG(CFG)
  ) u_banks (
      .clk_i      (clk_i),
      .fill_we_i  (fill_we),
      .fill_line_i(fill_line),
      .fill_dist_i(fill_dist),
      .fill_beat_i(fill_beat),
      .fill_data_i(fill_data),
      .ret_we_i   (ret_write),
      .ret_line_i (ret_q.line),
      .ret_dval_i (ret_q.dval),
      .read_i     (bank_read),
      .read_line_i(read_line),
      .copy_i     (copy_valid),
      .copy_line_i(copy_line),
      .slot_o     (read_slot_data),
      .dval_o     (read_dval),
      .record_o   (dist_rdata_all)
  );

  // line table updates
  hfps_pcache_lines #(
      .CFG(CFG)
  ) u_lines (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_q),
      .drop_i        (drop_i),
      .alloc_i       (alloc_onehot),
      .alloc_page_i  (act_q.page),
      .claim_i       (act_valid_q && !discard_q && act_found_q),
      .claim_onehot_i(act_onehot_q),
      .hit_room_i    (hit_fifo_ready),
      .join_room_i   (waiter_free),
      .ret_apply_i   (ret_apply),
      .ret_write_i   (ret_write),
      .ret_line_i    (ret_q.line),
      .copy_valid_i  (copy_valid),
      .copy_line_i   (copy_line),
      .flush_alloc_i (flush_alloc),
      .flush_onehot_i(flush_onehot),
      .done_valid_i  (done_valid),
      .done_line_i   (done_line),
      .valid_o       (line_valid_q),
      .filling_o     (line_filling_q),
      .dirty_o       (line_dirty_q),
      .copying_o     (line_copying_q),
      .page_o        (line_page_q),
      .pinned_o      (pinned),
      .pin_full_o    (pin_full)
  );

  // busy status
  logic work;
  logic bus_work;

  assign work = head_valid || act_valid_q || deliver_busy || ret_valid_q || flush_q || mshr_busy
      || wb_busy || hit_o || miss_o;
  // a registered hit or miss pulse keeps the clock for the edge that ends it, also under discard
  assign bus_work = mshr_bus_busy || wb_bus_busy || deliver_bus_busy || ret_valid_q || hit_o
      || miss_o;

  // the clock runs through the cycle of the registered clear and for the edge that loads a
  // change of discard_i
  assign idle_o = !work && (pinned == '0) && !clear_q;
  assign busy_o = clear_q || (discard_q != discard_i) || (discard_q ? bus_work : work);
  assign clear_busy_o = clear_q;

`ifndef SYNTHESIS
  // the checks take the clear as sampled before the edge, as the flops do. Simulators differ on
  // whether a disable reads a register loaded at this edge before or after its update.
  let sampled_clear = $sampled(
      clear_q
  ); a_victim_unpinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    victim_valid |-> !pinned[victim] && !line_filling_q[victim] && !line_copying_q[victim]);
  a_victim_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    victim_dirty == ((victim_onehot & line_valid_q & line_dirty_q) != '0));
  a_alloc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_onehot == (miss_alloc ? victim_onehot : '0));
  a_fill_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    fill_we |-> line_filling_q[fill_line] && !line_copying_q[fill_line]);
  a_read_known_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    read |-> pinned[read_line] && !line_filling_q[read_line]);
  a_drop_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    drop_i |-> !head_valid && !act_valid_q && !mshr_busy && pinned == '0);
  a_wb_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    (miss_wb |-> wb_line == victim) and (flush_alloc |-> wb_line == flush_line_q));
  a_read_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    read |-> line_page_q[read_line] == read_page);
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, ret_valid_i, dlv_ready_i, flush_i, drop_i, clear_i, discard_i}
  ));

  cp_cache_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) look_done && look_hit);
  cp_cache_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) miss_alloc);
  cp_cache_join :
  cover property (@(posedge clk_i) disable iff (!rst_ni) look_done && look_join);
  cp_cache_dirty_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) miss_wb);
  cp_cache_refill_waits_wb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) miss_alloc && (wb_match & ~wb_done) != '0);
  cp_cache_all_pinned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (~pinned) == '0);
  // a hit leaves the hit queue with its bank read, and its delivery follows in order
  cp_cache_hit_under_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_deliver.hit_pop && u_mshr.busy_q != '0);
  cp_cache_all_mshr_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_mshr.busy_q == '1);
`endif

endmodule
