module hfps_pcache
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // same name as the package default, as every unit of the top level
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
  localparam int unsigned WaiterIdBits = $clog2(Waiters);
  localparam int unsigned PinBits = 6;
  localparam logic [PinBits-1:0] PinMax = '1;
  localparam int unsigned HitDepth = 4;
  localparam int unsigned HitCountBits = $clog2(HitDepth + 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned RecordBits = 8 * PageDistBytes;

  typedef struct packed {
    tag_t                  tag;
    logic [LineIdBits-1:0] line;
    page_t                 page;
    mask_t                 mask;
  } pending_t;

  typedef struct packed {
    tag_t                  tag;
    logic [LineIdBits-1:0] line;
    page_t                 page;
    mask_t                 mask;
  } meta_t;

  // command
  mode_e                mode_q;
  logic  [AddrBits-1:0] coord_base_q;
  logic  [AddrBits-1:0] dist_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= ModeFps;
      coord_base_q <= '0;
      dist_base_q  <= '0;
    end else if (cmd_valid_i) begin
      mode_q       <= cmd_i.mode;
      coord_base_q <= cmd_i.page_coord_addr;
      dist_base_q  <= cmd_i.page_dist_addr;
    end
  end

  // line table
  logic  [Lines-1:0]              line_valid_q;
  logic  [Lines-1:0]              line_filling_q;
  logic  [Lines-1:0]              line_dirty_q;
  logic  [Lines-1:0]              line_copying_q;
  logic  [Lines-1:0][PinBits-1:0] line_pin_q;
  page_t [Lines-1:0]              line_page_q;
  logic  [Lines-1:0]              pinned;
  logic  [Lines-1:0]              pin_full;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      pinned[l]   = (line_pin_q[l] != '0);
      pin_full[l] = (line_pin_q[l] == PinMax);
    end
  end

  // requests
  logic      req_fifo_ready;
  logic      head_valid;
  page_req_t head;
  logic      head_pop;

  assign req_ready_o = req_fifo_ready || discard_i;

  hfps_fifo #(
      .T    (page_req_t),
      .DEPTH(2)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i || discard_i),
      .in_valid_i (req_valid_i && !discard_i),
      .in_ready_o (req_fifo_ready),
      .in_data_i  (req_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed here
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // tag match
  logic [     Lines-1:0] match;
  logic                  head_found;
  logic [LineIdBits-1:0] head_line;
  logic                  load_found;
  logic [LineIdBits-1:0] load_line;

  always_comb begin
    head_found = 1'b0;
    head_line  = '0;
    for (int l = 0; l < Lines; l++) begin
      match[l]   = line_valid_q[l] && line_page_q[l] == head.page;
      head_found = head_found || match[l];
      head_line  = head_line | (match[l] ? LineIdBits'(l) : '0);
    end
  end

  // the match was taken before this cycle's allocation lands in the table. A request for the page
  // being allocated joins that fill, and one that matched the victim's old page becomes a miss.
  logic                       miss_alloc;
  logic                       victim_valid;
  logic      [LineIdBits-1:0] victim;
  logic                       act_valid_q;
  page_req_t                  act_q;
  logic                       act_found_q;
  logic      [LineIdBits-1:0] act_line_q;
  logic      [     Lines-1:0] act_onehot_q;
  logic      [     Lines-1:0] act_claim_q;
  logic                       act_load;
  logic                       look_done;
  logic                       flush_q;

  logic      [     Lines-1:0] load_onehot;
  logic      [     Lines-1:0] victim_onehot;
  logic      [     Lines-1:0] alloc_onehot;
  logic                       head_same_page;

  assign head_same_page = head.page == act_q.page;

  always_comb begin
    load_found = head_found;
    load_line  = head_line;
    if (miss_alloc) begin
      if (head_same_page) begin
        load_found = 1'b1;
        load_line  = victim;
      end else if (head_line == victim) begin
        load_found = 1'b0;
      end
    end
  end

  // per line, since match holds at most one line
  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      if (miss_alloc && head_same_page) begin
        load_onehot[l] = victim_onehot[l];
      end else begin
        load_onehot[l] = match[l] && !alloc_onehot[l];
      end
    end
  end

  assign act_load = head_valid && !discard_i && (!act_valid_q || look_done);
  assign head_pop = act_load;

  // act_claim_q is the one-hot line of a hit or join in the action stage, zero otherwise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_claim_q <= '0;
    end else if (clear_i || discard_i) begin
      act_valid_q <= 1'b0;
      act_claim_q <= '0;
    end else if (act_load) begin
      act_valid_q <= 1'b1;
      act_claim_q <= load_onehot;
    end else if (look_done) begin
      act_valid_q <= 1'b0;
      act_claim_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_load) begin
      act_q        <= head;
      act_found_q  <= load_found;
      act_line_q   <= load_line;
      act_onehot_q <= load_onehot;
    end
  end

  // action on the registered match
  logic [LineIdBits-1:0] look_line;
  logic                  look_filling;
  logic                  look_pin_full;
  logic                  look_hit;
  logic                  look_join;
  logic                  look_miss;
  logic                  victim_dirty;

  assign look_line     = act_line_q;
  assign look_filling  = (line_filling_q & act_onehot_q) != '0;
  assign look_pin_full = (pin_full & act_onehot_q) != '0;
  assign victim_dirty  = (victim_onehot & line_valid_q & line_dirty_q) != '0;

  // the units that take a miss
  logic           mshr_free;
  logic           waiter_free;
  logic           wb_ready;
  logic           hit_fifo_ready;
  logic           miss_wb;
  logic [Wbs-1:0] wb_match;
  logic [Wbs-1:0] wb_done;

  assign look_hit  = act_found_q && !look_filling;
  assign look_join = act_found_q && look_filling;
  assign look_miss = !act_found_q;

  always_comb begin
    look_done = 1'b0;
    if (act_valid_q && !discard_i) begin
      if (look_hit) begin
        look_done = hit_fifo_ready && !look_pin_full;
      end else if (look_join) begin
        look_done = waiter_free && !look_pin_full;
      end else begin
        look_done = mshr_free && waiter_free && victim_valid && (!victim_dirty || (wb_ready && !flush_q));
      end
    end
  end

  assign miss_alloc = look_done && look_miss;
  assign miss_wb    = miss_alloc && victim_dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o  <= 1'b0;
      miss_o <= 1'b0;
    end else begin
      hit_o  <= look_done && look_hit;
      miss_o <= look_done && !look_hit;
    end
  end

  // flush scan
  logic [     Lines-1:0] flush_pool;
  logic                  flush_found;
  logic                  flush_found_q;
  logic                  flush_next_found;
  logic [LineIdBits-1:0] flush_next_line;
  logic [     Lines-1:0] flush_search;
  logic                  flush_left;
  logic [LineIdBits-1:0] flush_line_q;
  logic                  flush_take;
  logic                  flush_alloc;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      flush_pool[l] = line_valid_q[l] && line_dirty_q[l] && !line_filling_q[l] && !line_copying_q[l];
    end
    // a dirty line whose copy is still pending is written back again once the copy is read
    flush_left = (line_valid_q & line_dirty_q) != '0;
  end

  // the flush line is chosen a cycle ahead, without the line offered in this cycle whether or not
  // the flush takes it, and checked again when it is used.
  always_comb begin
    flush_search = flush_pool;
    if (flush_found_q) begin
      flush_search[flush_line_q] = 1'b0;
    end
  end

  hfps_pcache_first #(
      .WIDTH(Lines)
  ) u_flush_first (
      .bits_i (flush_search),
      .found_o(flush_next_found),
      .index_o(flush_next_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_found_q <= 1'b0;
      flush_line_q  <= '0;
    end else begin
      flush_found_q <= flush_next_found;
      flush_line_q  <= flush_next_line;
    end
  end

  assign flush_found = flush_found_q && flush_pool[flush_line_q];

  // a miss takes no dirty victim during a flush, so the write-back page select follows flush_q
  assign flush_take  = flush_q && flush_found && wb_ready;
  assign flush_alloc = flush_take && !discard_i;

  // the line table takes the allocation from its own line's dirty bit rather than from
  // victim_dirty, to keep the wide reduction off the paths into the 64 lines
  logic miss_ready;
  logic wb_free;

  assign miss_ready = act_valid_q && !discard_i && look_miss && mshr_free && waiter_free;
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

  assign victim_lost = (act_valid_q && act_found_q && act_line_q == victim)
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
      .valid_o(victim_valid),
      .line_o(victim),
      .onehot_o(victim_onehot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (clear_i || discard_i) begin
      flush_q <= 1'b0;
    end else if (flush_i) begin
      flush_q <= 1'b1;
    end else if (!flush_left) begin
      flush_q <= 1'b0;
    end
  end

  // fills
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
      .clear_i          (clear_i),
      .discard_i        (discard_i),
      .coord_base_i     (coord_base_q),
      .dist_base_i      (dist_base_q),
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

  // write-backs
  logic                   wb_alloc;
  page_t                  wb_page;
  logic  [LineIdBits-1:0] wb_line;
  logic  [RecordBits-1:0] dist_rdata_all;
  logic                   wb_busy;
  logic                   wb_bus_busy;

  assign wb_alloc = miss_wb || flush_alloc;
  assign wb_page  = flush_q ? line_page_q[flush_line_q] : line_page_q[victim];
  assign wb_line  = flush_q ? flush_line_q : victim;

  hfps_pcache_wb #(
      .CFG     (CFG),
      .wr_req_t(wr_req_t),
      .wr_dat_t(wr_dat_t),
      .wr_rsp_t(wr_rsp_t),
      .WBS     (Wbs)
  ) u_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .discard_i     (discard_i),
      .dist_base_i   (dist_base_q),
      .alloc_ready_o (wb_ready),
      .alloc_valid_i (wb_alloc),
      .alloc_page_i  (wb_page),
      .alloc_line_i  (wb_line),
      .match_page_i  (act_q.page),
      .match_o       (wb_match),
      .done_o        (wb_done),
      .copy_valid_o  (copy_valid),
      .copy_line_o   (copy_line),
      .copy_data_i   (dist_rdata_all),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req_o),
      .wr_dat_valid_o(wr_dat_valid_o),
      .wr_dat_ready_i(wr_dat_ready_i),
      .wr_dat_o      (wr_dat_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i      (wr_rsp_i),
      .busy_o        (wb_busy),
      .bus_busy_o    (wb_bus_busy)
  );

  // ret stage, which yields the distance banks' write port to a fill beat
  logic      ret_valid_q;
  page_ret_t ret_q;
  logic      ret_apply;
  logic      ret_write;

  assign ret_apply   = ret_valid_q && !(fill_we && fill_dist);
  assign ret_write   = ret_apply && ret_q.write && !discard_i;
  assign ret_ready_o = !ret_valid_q || ret_apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else if (clear_i) begin
      ret_valid_q <= 1'b0;
    end else if (ret_ready_o) begin
      ret_valid_q <= ret_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_ready_o && ret_valid_i) begin
      ret_q <= ret_i;
    end
  end

  // hits, in arrival order
  logic                        hit_push;
  logic                        hit_valid;
  pending_t                    hit_head;
  pending_t                    hit_entry;
  logic     [HitCountBits-1:0] hit_count;
  logic                        hit_pop;

  assign hit_push       = look_done && look_hit;
  assign hit_entry.tag  = act_q.tag;
  assign hit_entry.line = look_line;
  assign hit_entry.page = act_q.page;
  assign hit_entry.mask = act_q.mask;

  hfps_fifo #(
      .T    (pending_t),
      .DEPTH(HitDepth)
  ) u_hit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (hit_push),
      .in_ready_o (hit_fifo_ready),
      .in_data_i  (hit_entry),
      .out_valid_o(hit_valid),
      .out_ready_i(hit_pop),
      .out_data_o (hit_head),
      .count_o    (hit_count)
  );

  // requests waiting for a fill
  logic     [     Waiters-1:0] waiter_valid_q;
  logic     [     Waiters-1:0] waiter_ready_q;
  pending_t [     Waiters-1:0] waiter_q;
  logic     [WaiterIdBits-1:0] waiter_free_id;
  logic                        waiter_push;
  pending_t                    waiter_entry;

  always_comb begin
    waiter_free    = 1'b0;
    waiter_free_id = '0;
    for (int w = Waiters - 1; w >= 0; w--) begin
      if (!waiter_valid_q[w]) begin
        waiter_free    = 1'b1;
        waiter_free_id = WaiterIdBits'(w);
      end
    end
  end

  assign waiter_push       = look_done && !look_hit;
  assign waiter_entry.tag  = act_q.tag;
  assign waiter_entry.line = look_miss ? victim : look_line;
  assign waiter_entry.page = act_q.page;
  assign waiter_entry.mask = act_q.mask;

  // delivery choice. A line whose accepted ret has not been written yet is not read.
  logic                        hit_ok;
  logic     [     Waiters-1:0] waiter_ok;
  logic                        waiter_sel_valid;
  logic     [WaiterIdBits-1:0] waiter_sel;
  logic                        prefer_waiter_q;
  logic                        pick_waiter;
  logic                        take_waiter;
  logic                        take_hit;
  logic                        read_slot;
  logic                        d_valid_q;
  meta_t                       d_meta_q;
  logic     [OutCountBits-1:0] out_count;
  logic                        out_ready;
  logic                        out_pop;
  pending_t                    sel;
  logic                        ret_pending;

  assign ret_pending = ret_valid_q && ret_q.write;
  assign hit_ok = hit_valid && !(ret_pending && ret_q.line == hit_head.line);

  // each waiter's line is compared with the ret register's next line a cycle ahead, to keep the
  // compare off the delivery choice. A free slot is compared with the entry that may be pushed.
  logic [Waiters-1:0] ret_match_q;
  logic               ret_load;

  assign ret_load = ret_ready_o && ret_valid_i;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Waiters; w++) begin
      logic [LineIdBits-1:0] line;
      line = waiter_valid_q[w] ? waiter_q[w].line : waiter_entry.line;
      ret_match_q[w] <= ret_load ? (ret_i.line == line) : (ret_q.line == line);
    end
  end

  always_comb begin
    for (int w = 0; w < Waiters; w++) begin
      waiter_ok[w] = waiter_valid_q[w] && waiter_ready_q[w] && !(ret_pending && ret_match_q[w]);
    end
    waiter_sel_valid = 1'b0;
    waiter_sel       = '0;
    for (int w = Waiters - 1; w >= 0; w--) begin
      if (waiter_ok[w]) begin
        waiter_sel_valid = 1'b1;
        waiter_sel       = WaiterIdBits'(w);
      end
    end
  end

  assign out_pop = dlv_valid_o && dlv_ready_i;
  assign read_slot = !copy_valid && !discard_i
      && (32'(out_count) + 32'(d_valid_q) < OutDepth || out_pop);
  // a hit held back by a ret of its line does not hand its turn to a waiter, to keep the ret
  // compare off the read address select
  assign pick_waiter = waiter_sel_valid && (prefer_waiter_q || !hit_valid);
  assign take_waiter = read_slot && pick_waiter;
  assign take_hit = read_slot && hit_ok && !pick_waiter;
  assign hit_pop = take_hit;
  assign sel = pick_waiter ? waiter_q[waiter_sel] : hit_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_waiter_q <= 1'b0;
      d_valid_q       <= 1'b0;
    end else if (clear_i) begin
      prefer_waiter_q <= 1'b0;
      d_valid_q       <= 1'b0;
    end else begin
      if (take_waiter || take_hit) begin
        prefer_waiter_q <= take_hit;
      end
      d_valid_q <= take_waiter || take_hit;
    end
  end

  // loaded every cycle, because d_valid_q marks the one cycle in which it is used
  always_ff @(posedge clk_i) begin
    d_meta_q.tag  <= sel.tag;
    d_meta_q.line <= sel.line;
    d_meta_q.page <= sel.page;
    d_meta_q.mask <= sel.mask;
  end

  // waiter table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_valid_q <= '0;
      waiter_ready_q <= '0;
    end else if (clear_i) begin
      waiter_valid_q <= '0;
      waiter_ready_q <= '0;
    end else begin
      if (done_valid) begin
        for (int w = 0; w < Waiters; w++) begin
          if (waiter_q[w].line == done_line) begin
            waiter_ready_q[w] <= 1'b1;
          end
        end
      end
      if (take_waiter) begin
        waiter_valid_q[waiter_sel] <= 1'b0;
        waiter_ready_q[waiter_sel] <= 1'b0;
      end
      if (waiter_push) begin
        waiter_valid_q[waiter_free_id] <= 1'b1;
        waiter_ready_q[waiter_free_id] <= look_join && done_valid && done_line == look_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (waiter_push) begin
      waiter_q[waiter_free_id] <= waiter_entry;
    end
  end

  // line banks
  point_t [Lanes-1:0] read_slot_data;
  dist_t  [Lanes-1:0] read_dval;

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
      .read_i     (take_waiter || take_hit),
      .read_line_i(sel.line),
      .copy_i     (copy_valid),
      .copy_line_i(copy_line),
      .slot_o     (read_slot_data),
      .dval_o     (read_dval),
      .record_o   (dist_rdata_all)
  );

  // deliveries
  page_dlv_t out_entry;

  always_comb begin
    out_entry.tag  = d_meta_q.tag;
    out_entry.line = d_meta_q.line;
    out_entry.page = d_meta_q.page;
    out_entry.mask = d_meta_q.mask;
    out_entry.slot = read_slot_data;
    out_entry.dval = read_dval;
  end

  hfps_fifo #(
      .T    (page_dlv_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (d_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(dlv_valid_o),
      .out_ready_i(dlv_ready_i),
      .out_data_o (dlv_o),
      .count_o    (out_count)
  );

  // line table updates
  logic hit_ready;

  assign hit_ready = act_valid_q && !discard_i && act_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q   <= '0;
      line_filling_q <= '0;
      line_dirty_q   <= '0;
      line_copying_q <= '0;
      line_pin_q     <= '0;
    end else if (clear_i) begin
      line_valid_q   <= '0;
      line_filling_q <= '0;
      line_dirty_q   <= '0;
      line_copying_q <= '0;
      line_pin_q     <= '0;
    end else begin
      for (int l = 0; l < Lines; l++) begin
        logic inc;
        logic dec;
        // look_done of a hit or join, taken from this line's own pin and fill state
        inc = hit_ready && act_onehot_q[l] && !pin_full[l]
            && (line_filling_q[l] ? waiter_free : hit_fifo_ready);
        dec = ret_apply && ret_q.line == LineIdBits'(l);
        if (alloc_onehot[l]) begin
          line_pin_q[l] <= PinBits'(1);
        end else if (inc && !dec) begin
          line_pin_q[l] <= line_pin_q[l] + 1'b1;
        end else if (dec && !inc) begin
          line_pin_q[l] <= line_pin_q[l] - 1'b1;
        end
      end

      if (drop_i) begin
        line_valid_q <= line_valid_q & line_filling_q;
        line_dirty_q <= line_dirty_q & line_filling_q;
      end

      if (copy_valid) begin
        line_copying_q[copy_line] <= 1'b0;
      end

      if (flush_alloc) begin
        line_dirty_q[flush_line_q]   <= 1'b0;
        line_copying_q[flush_line_q] <= 1'b1;
      end

      for (int l = 0; l < Lines; l++) begin
        if (alloc_onehot[l]) begin
          line_valid_q[l]   <= 1'b1;
          line_filling_q[l] <= 1'b1;
          line_dirty_q[l]   <= 1'b0;
          line_copying_q[l] <= line_valid_q[l] && line_dirty_q[l];
        end
      end

      if (done_valid) begin
        line_filling_q[done_line] <= 1'b0;
      end

      // a ret lands after any flush copy of this cycle, so the line must stay dirty
      if (ret_write) begin
        line_dirty_q[ret_q.line] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lines; l++) begin
      if (alloc_onehot[l]) begin
        line_page_q[l] <= act_q.page;
      end
    end
  end

  // status
  logic work;
  logic bus_work;

  assign work = head_valid || act_valid_q || hit_valid || (waiter_valid_q != '0) || d_valid_q || dlv_valid_o
      || ret_valid_q || flush_q || mshr_busy || wb_busy || hit_o || miss_o;
  // a registered hit or miss pulse keeps the clock for the edge that ends it, also under discard
  assign bus_work = mshr_bus_busy || wb_bus_busy || d_valid_q || dlv_valid_o || ret_valid_q || hit_o
      || miss_o;

  assign idle_o = !work && (pinned == '0);
  assign busy_o = discard_i ? bus_work : work;
  assign clear_busy_o = 1'b0;

`ifndef SYNTHESIS
  logic [  Lines-1:0] act_match;
  logic [Waiters-1:0] ret_same_line;

  always_comb begin
    for (int w = 0; w < Waiters; w++) begin
      ret_same_line[w] = (ret_q.line == waiter_q[w].line);
    end
  end

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      act_match[l] = line_valid_q[l] && line_page_q[l] == act_q.page;
    end
  end

  // every looked-up request is delivered exactly once
  int unsigned undelivered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undelivered_q <= 0;
    end else if (clear_i) begin
      undelivered_q <= 0;
    end else begin
      undelivered_q <= undelivered_q + 32'(look_done) - 32'(out_pop);
    end
  end

  a_delivered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    undelivered_q == 32'(hit_count) + 32'($countones(
      waiter_valid_q
  )) + 32'(d_valid_q) + 32'(out_count));

  a_dlv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    dlv_valid_o && !dlv_ready_i |=> dlv_valid_o && $stable(
      dlv_o
  ));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) d_valid_q |-> out_ready);
  a_page_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) head_valid |-> $onehot0(
      match
  ));
  a_act_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    act_valid_q |-> (act_found_q ? act_match[act_line_q] : act_match == '0));
  a_victim_unpinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    victim_valid |-> !pinned[victim] && !line_filling_q[victim] && !line_copying_q[victim]);
  a_act_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    act_valid_q |-> act_onehot_q == (act_found_q ? Lines'(1) << act_line_q : '0));
  a_alloc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_onehot == (miss_alloc ? victim_onehot : '0));
  a_ret_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    ret_apply |-> pinned[ret_q.line] && line_valid_q[ret_q.line] && !line_filling_q[ret_q.line]);
  a_fill_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_we |-> line_filling_q[fill_line] && !line_copying_q[fill_line]);
  a_done_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    done_valid |-> line_filling_q[done_line]);
  a_filling_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (line_filling_q & ~line_valid_q) == '0);
  a_dirty_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (line_dirty_q & ~line_valid_q) == '0 && (line_dirty_q & line_filling_q) == '0);
  a_read_known_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (take_hit || take_waiter) |-> pinned[sel.line] && !line_filling_q[sel.line]);
  a_waiter_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) waiter_push |-> waiter_free);
  a_drop_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    drop_i |-> !head_valid && !act_valid_q && !mshr_busy && pinned == '0);
  a_wb_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (miss_wb |-> wb_line == victim) and (flush_alloc |-> wb_line == flush_line_q));
  a_ret_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    ret_pending |-> (waiter_valid_q & (ret_match_q ^ ret_same_line)) == '0);
  a_read_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (take_hit || take_waiter) |-> line_page_q[sel.line] == sel.page);
  a_copy_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    copy_valid |-> !(take_hit || take_waiter));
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
`endif

endmodule
