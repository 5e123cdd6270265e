module hfps_max
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type blkmax_t = hfps_pkg::blkmax_t,
    parameter type sample_t = hfps_pkg::sample_t,
    parameter type dbg_req_t = hfps_pkg::dbg_req_t
) (
    input  logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // sampled by disable iff
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      clear_i,
    input  logic      discard_i,
    output logic      clear_busy_o,
    input  logic      upd_valid_i,
    output logic      upd_ready_o,
    input  blkmax_t   upd_i,
    input  logic      walk_valid_i,
    output logic      walk_ready_o,
    output logic      sample_valid_o,
    input  logic      sample_ready_i,
    output sample_t   sample_o,
    input  logic      dbg_req_valid_i,
    input  dbg_req_t  dbg_req_i,
    output logic      dbg_rsp_valid_o,
    output dbg_data_t dbg_rsp_o,
    output logic      busy_o
);

  localparam int unsigned Pages = 1 << CFG.page_bits;
  localparam int unsigned Levels = 4;
  localparam int unsigned PathBits = Levels * LaneBits;
  localparam int unsigned Words0 = Pages / Lanes;
  localparam int unsigned Words1 = (Pages / 256 > 1) ? Pages / 256 : 1;
  localparam int unsigned Words2 = (Pages / 4096 > 1) ? Pages / 4096 : 1;
  localparam int unsigned Words3 = 1;
  localparam int unsigned Bits0 = (Words0 > 1) ? $clog2(Words0) : 1;
  localparam int unsigned Bits1 = (Words1 > 1) ? $clog2(Words1) : 1;
  localparam int unsigned Bits2 = (Words2 > 1) ? $clog2(Words2) : 1;
  localparam int unsigned Bits3 = 1;

  typedef logic [PathBits-1:0] path_t;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkWait,
    WalkCapture,
    WalkPick,
    WalkLeaf,
    WalkOut
  } walk_state_e;

  typedef enum logic [1:0] {
    DbgIdle,
    DbgPending,
    DbgRead
  } dbg_state_e;

  // level ports
  logic  [Levels-1:0]               level_clear_busy;
  logic  [Levels-1:0]               level_idle;
  logic  [Levels-1:0]               level_refresh_en;
  path_t [Levels-1:0]               level_ahead_word;
  logic  [Levels-1:0]               level_wr_valid;
  path_t [Levels-1:0]               level_wr_word;
  logic  [Levels-1:0][LaneBits-1:0] level_wr_lane;
  key_t  [Levels-1:0]               level_wr_key;
  logic  [Levels-1:0]               level_up_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // top word always zero
  path_t [Levels-1:0]               level_up_ahead_word;
  path_t [Levels-1:0]               level_up_word;
  key_t  [Levels-1:0]               level_up_key;
  logic  [Levels-1:0]               level_rd_valid;
  path_t                            level_rd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  key_t  [Levels-1:0][   Lanes-1:0] level_rd_keys;
  logic                             all_idle;
  logic                             clearing;

  assign clearing = |level_clear_busy;

  // an upper level refreshes only once every level below has drained
  assign level_refresh_en[0] = 1'b1;
  for (genvar l = 1; l < Levels; l++) begin : g_refresh_en
    assign level_refresh_en[l] = &level_idle[l-1:0];
  end

  // update register
  logic    upd_fire;
  logic    walk_busy;
  logic    dbg_issue;
  logic    alive_q;
  logic    write_valid_q;
  blkmax_t write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // the ready depends on registers and the clear and discard inputs only, and
  // walks and debug reads wait for the update register to empty
  assign upd_ready_o = alive_q && (discard_i || (!clearing && !clear_i && !walk_busy));
  assign upd_fire = upd_valid_i && upd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else if (clear_i) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= upd_fire && !discard_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_fire) begin
      write_q <= upd_i;
    end
  end

  assign all_idle = &level_idle && !write_valid_q;

  assign level_ahead_word[0] = path_t'(upd_i.page) >> LaneBits;
  assign level_wr_valid[0] = write_valid_q;
  assign level_wr_word[0] = path_t'(write_q.page) >> LaneBits;
  assign level_wr_lane[0] = LaneBits'(write_q.page);
  assign level_wr_key[0] = write_q.key;

  // parent entry writes
  for (genvar l = 1; l < Levels; l++) begin : g_link
    assign level_ahead_word[l] = level_up_ahead_word[l-1] >> LaneBits;
    assign level_wr_valid[l] = level_up_valid[l-1];
    assign level_wr_word[l] = level_up_word[l-1] >> LaneBits;
    assign level_wr_lane[l] = LaneBits'(level_up_word[l-1]);
    assign level_wr_key[l] = level_up_key[l-1];
  end

  hfps_max_level #(
      .WORDS(Words0)
  ) u_level0 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .clear_busy_o   (level_clear_busy[0]),
      .ahead_word_i   (Bits0'(level_ahead_word[0])),
      .wr_valid_i     (level_wr_valid[0]),
      .wr_word_i      (Bits0'(level_wr_word[0])),
      .wr_lane_i      (level_wr_lane[0]),
      .wr_key_i       (level_wr_key[0]),
      .refresh_en_i   (level_refresh_en[0]),
      .up_ahead_word_o(level_up_ahead_word[0][Bits0-1:0]),
      .up_valid_o     (level_up_valid[0]),
      .up_word_o      (level_up_word[0][Bits0-1:0]),
      .up_key_o       (level_up_key[0]),
      .idle_o         (level_idle[0]),
      .rd_valid_i     (level_rd_valid[0]),
      .rd_word_i      (Bits0'(level_rd_word)),
      .rd_keys_o      (level_rd_keys[0])
  );

  hfps_max_level #(
      .WORDS(Words1)
  ) u_level1 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .clear_busy_o   (level_clear_busy[1]),
      .ahead_word_i   (Bits1'(level_ahead_word[1])),
      .wr_valid_i     (level_wr_valid[1]),
      .wr_word_i      (Bits1'(level_wr_word[1])),
      .wr_lane_i      (level_wr_lane[1]),
      .wr_key_i       (level_wr_key[1]),
      .refresh_en_i   (level_refresh_en[1]),
      .up_ahead_word_o(level_up_ahead_word[1][Bits1-1:0]),
      .up_valid_o     (level_up_valid[1]),
      .up_word_o      (level_up_word[1][Bits1-1:0]),
      .up_key_o       (level_up_key[1]),
      .idle_o         (level_idle[1]),
      .rd_valid_i     (level_rd_valid[1]),
      .rd_word_i      (Bits1'(level_rd_word)),
      .rd_keys_o      (level_rd_keys[1])
  );

  hfps_max_level #(
      .WORDS(Words2)
  ) u_level2 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .clear_busy_o   (level_clear_busy[2]),
      .ahead_word_i   (Bits2'(level_ahead_word[2])),
      .wr_valid_i     (level_wr_valid[2]),
      .wr_word_i      (Bits2'(level_wr_word[2])),
      .wr_lane_i      (level_wr_lane[2]),
      .wr_key_i       (level_wr_key[2]),
      .refresh_en_i   (level_refresh_en[2]),
      .up_ahead_word_o(level_up_ahead_word[2][Bits2-1:0]),
      .up_valid_o     (level_up_valid[2]),
      .up_word_o      (level_up_word[2][Bits2-1:0]),
      .up_key_o       (level_up_key[2]),
      .idle_o         (level_idle[2]),
      .rd_valid_i     (level_rd_valid[2]),
      .rd_word_i      (Bits2'(level_rd_word)),
      .rd_keys_o      (level_rd_keys[2])
  );

  hfps_max_level #(
      .WORDS(Words3)
  ) u_level3 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .clear_busy_o   (level_clear_busy[3]),
      .ahead_word_i   (Bits3'(level_ahead_word[3])),
      .wr_valid_i     (level_wr_valid[3]),
      .wr_word_i      (Bits3'(level_wr_word[3])),
      .wr_lane_i      (level_wr_lane[3]),
      .wr_key_i       (level_wr_key[3]),
      .refresh_en_i   (level_refresh_en[3]),
      .up_ahead_word_o(level_up_ahead_word[3][Bits3-1:0]),
      .up_valid_o     (level_up_valid[3]),
      .up_word_o      (level_up_word[3][Bits3-1:0]),
      .up_key_o       (level_up_key[3]),
      .idle_o         (level_idle[3]),
      .rd_valid_i     (level_rd_valid[3]),
      .rd_word_i      (Bits3'(level_rd_word)),
      .rd_keys_o      (level_rd_keys[3])
  );

  assign level_up_ahead_word[0][PathBits-1:Bits0] = '0;
  assign level_up_word[0][PathBits-1:Bits0] = '0;
  assign level_up_ahead_word[1][PathBits-1:Bits1] = '0;
  assign level_up_word[1][PathBits-1:Bits1] = '0;
  assign level_up_ahead_word[2][PathBits-1:Bits2] = '0;
  assign level_up_word[2][PathBits-1:Bits2] = '0;
  assign level_up_ahead_word[3][PathBits-1:Bits3] = '0;
  assign level_up_word[3][PathBits-1:Bits3] = '0;

  // top key
  key_t top_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_q <= '0;
    end else if (clear_i) begin
      top_q <= '0;
    end else if (level_up_valid[Levels-1]) begin
      top_q <= level_up_key[Levels-1];
    end
  end

  // leaf point table
  logic   leaf_ce;
  logic   leaf_we;
  page_t  leaf_addr;
  coord_t leaf_rdata;
  logic   walk_leaf_read;
  page_t  walk_page;
  logic   dbg_leaf_read;
  page_t  dbg_page;

  assign leaf_we = write_valid_q;
  assign leaf_ce = write_valid_q || walk_leaf_read || dbg_leaf_read;
  always_comb begin
    if (walk_leaf_read) begin
      leaf_addr = walk_page;
    end else if (dbg_leaf_read) begin
      leaf_addr = dbg_page;
    end else begin
      leaf_addr = write_q.page;
    end
  end

  hfps_ram_sp #(
      .DEPTH(Pages),
      .WIDTH($bits(coord_t))
  ) u_leaf (
      .clk_i  (clk_i),
      .ce_i   (leaf_ce),
      .we_i   (leaf_we),
      .addr_i (leaf_addr),
      .wdata_i(write_q.pos),
      .rdata_o(leaf_rdata)
  );

  // top-down walk
  walk_state_e                walk_state_q;
  logic        [         1:0] walk_level_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // path wider than page number
  path_t                      walk_path_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   Lanes-1:0] walk_match;
  logic        [LaneBits-1:0] walk_lane_q;
  sample_t                    sample_q;
  logic        [LaneBits-1:0] walk_lane;
  path_t                      walk_path_next;
  logic                       walk_fire;
  logic                       walk_start;
  logic                       walk_read;
  logic        [         1:0] walk_read_level;

  assign walk_ready_o = alive_q && walk_state_q == WalkIdle && !clearing && !clear_i;
  assign walk_fire = walk_valid_i && walk_ready_o;
  assign walk_busy = walk_state_q != WalkIdle;
  assign walk_start = walk_state_q == WalkWait && all_idle && !discard_i;

  // the lane whose key equals the top key, as live keys never tie
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      walk_match[i] = level_rd_keys[walk_level_q][i] == top_q;
    end
    walk_lane = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (walk_match[i]) begin
        walk_lane = LaneBits'(i);
      end
    end
  end

  assign walk_path_next = {walk_path_q[PathBits-LaneBits-1:0], walk_lane_q};

  // the read of a walk step does not wait for discard_i, so that the bank enables
  // see no input port. A discarded walk leaves a read that nothing takes.
  assign walk_read = (walk_state_q == WalkWait && all_idle)
                  || (walk_state_q == WalkPick && walk_level_q != '0);
  assign walk_read_level = (walk_state_q == WalkWait) ? 2'(Levels - 1) : walk_level_q - 1'b1;
  assign walk_leaf_read = walk_state_q == WalkPick && walk_level_q == '0;
  assign walk_page = page_t'(walk_path_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      walk_level_q <= '0;
      walk_path_q  <= '0;
    end else if (clear_i) begin
      walk_state_q <= WalkIdle;
      walk_level_q <= '0;
      walk_path_q  <= '0;
    end else begin
      case (walk_state_q)
        WalkIdle: begin
          if (walk_fire && !discard_i) begin
            walk_state_q <= WalkWait;
          end
        end
        WalkWait: begin
          if (discard_i) begin
            walk_state_q <= WalkIdle;
          end else if (walk_start) begin
            walk_state_q <= WalkCapture;
            walk_level_q <= 2'(Levels - 1);
            walk_path_q  <= '0;
          end
        end
        WalkCapture: begin
          walk_state_q <= discard_i ? WalkIdle : WalkPick;
        end
        WalkPick: begin
          walk_path_q <= walk_path_next;
          if (discard_i) begin
            walk_state_q <= WalkIdle;
          end else if (walk_level_q == '0) begin
            walk_state_q <= WalkLeaf;
          end else begin
            walk_level_q <= walk_level_q - 1'b1;
            walk_state_q <= WalkCapture;
          end
        end
        WalkLeaf: begin
          walk_state_q <= discard_i ? WalkIdle : WalkOut;
        end
        WalkOut: begin
          if (sample_ready_i) begin
            walk_state_q <= WalkIdle;
          end
        end
        default: walk_state_q <= WalkIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    // compared and encoded as read, so the next read address has no logic before it
    if (walk_state_q == WalkCapture) begin
      walk_lane_q <= walk_lane;
    end
    if (walk_state_q == WalkLeaf) begin
      sample_q.key  <= top_q;
      sample_q.pos  <= leaf_rdata;
      sample_q.page <= page_t'(walk_path_q);
    end
  end

  assign sample_valid_o = walk_state_q == WalkOut;
  assign sample_o = sample_q;

  // debug reads
  dbg_state_e dbg_state_q;
  dbg_table_e dbg_table_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // window wider than largest table
  logic [19:0] dbg_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dbg_rsp_valid_q;
  dbg_data_t dbg_rsp_q;
  logic dbg_accept;
  logic [1:0] dbg_level;
  logic dbg_level_read;

  assign dbg_accept = dbg_req_valid_i && dbg_req_i.table_sel inside {DbgLevel0, DbgLevel1,
      DbgLevel2, DbgLevel3, DbgTop, DbgLeaf};
  assign dbg_issue = dbg_state_q == DbgPending && all_idle && !clearing && !walk_busy;
  assign dbg_level = 2'(dbg_table_q - DbgLevel0);
  assign dbg_level_read = dbg_issue && dbg_table_q inside {DbgLevel0, DbgLevel1, DbgLevel2,
      DbgLevel3};
  assign dbg_leaf_read = dbg_issue && dbg_table_q == DbgLeaf;
  assign dbg_page = page_t'(dbg_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_state_q <= DbgIdle;
      dbg_table_q <= DbgLevel0;
      dbg_addr_q <= '0;
      dbg_rsp_valid_q <= 1'b0;
      dbg_rsp_q <= '0;
    end else begin
      dbg_rsp_valid_q <= 1'b0;
      case (dbg_state_q)
        DbgIdle: begin
          if (dbg_accept) begin
            dbg_state_q <= DbgPending;
            dbg_table_q <= dbg_req_i.table_sel;
            dbg_addr_q  <= dbg_req_i.addr;
          end
        end
        DbgPending: begin
          if (dbg_issue) begin
            if (dbg_table_q == DbgTop) begin
              dbg_rsp_valid_q <= 1'b1;
              dbg_rsp_q <= DbgDataBits'(top_q);
              dbg_state_q <= DbgIdle;
            end else begin
              dbg_state_q <= DbgRead;
            end
          end
        end
        DbgRead: begin
          dbg_rsp_valid_q <= 1'b1;
          if (dbg_table_q == DbgLeaf) begin
            dbg_rsp_q <= DbgDataBits'(leaf_rdata);
          end else begin
            dbg_rsp_q <= DbgDataBits'(level_rd_keys[dbg_level][LaneBits'(dbg_addr_q)]);
          end
          dbg_state_q <= DbgIdle;
        end
        default: dbg_state_q <= DbgIdle;
      endcase
    end
  end

  assign dbg_rsp_valid_o = dbg_rsp_valid_q;
  assign dbg_rsp_o = dbg_rsp_q;

  // shared level read port
  always_comb begin
    level_rd_valid = '0;
    if (walk_read) begin
      level_rd_valid[walk_read_level] = 1'b1;
    end else if (dbg_level_read) begin
      level_rd_valid[dbg_level] = 1'b1;
    end
  end

  // the word follows the walk state alone, which agrees with every read, so that
  // the bank address does not wait for all_idle and the discard. A walk reads only
  // the one-word top level while it waits, and that level ignores the word.
  assign level_rd_word = (walk_state_q == WalkIdle) ? path_t'(dbg_addr_q) >> LaneBits
                                                    : walk_path_next;

  assign clear_busy_o = clearing;
  assign busy_o = clearing || !all_idle || walk_state_q != WalkIdle || dbg_state_q != DbgIdle
               || dbg_rsp_valid_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // shadow copy of levels
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */
  // testbench code
  key_t shadow0[Pages];
  key_t shadow1[Words0];
  key_t shadow2[Words1];
  key_t shadow3[Words2];
  key_t shadow_top;
  int dirty[Levels][$];
  bit dirty_mark0[Words0];
  bit dirty_mark1[Words1];
  bit dirty_mark2[Words2];
  bit dirty_mark3[Words3];

  function automatic key_t child(int level, int entry);
    case (level)
      0: return shadow0[entry];
      1: return shadow1[entry];
      2: return shadow2[entry];
      default: return shadow3[entry];
    endcase
  endfunction

  function automatic key_t parent(int level, int word);
    case (level)
      0: return shadow1[word];
      1: return shadow2[word];
      2: return shadow3[word];
      default: return shadow_top;
    endcase
  endfunction

  function automatic int entries(int level);
    case (level)
      0: return Pages;
      1: return Words0;
      2: return Words1;
      default: return Words2;
    endcase
  endfunction

  function automatic void mark(int level, int word);
    case (level)
      0:
      if (!dirty_mark0[word]) begin
        dirty_mark0[word] = 1'b1;
        dirty[0].push_back(word);
      end
      1:
      if (!dirty_mark1[word]) begin
        dirty_mark1[word] = 1'b1;
        dirty[1].push_back(word);
      end
      2:
      if (!dirty_mark2[word]) begin
        dirty_mark2[word] = 1'b1;
        dirty[2].push_back(word);
      end
      default:
      if (!dirty_mark3[word]) begin
        dirty_mark3[word] = 1'b1;
        dirty[3].push_back(word);
      end
    endcase
  endfunction

  function automatic void unmark(int level, int word);
    case (level)
      0: dirty_mark0[word] = 1'b0;
      1: dirty_mark1[word] = 1'b0;
      2: dirty_mark2[word] = 1'b0;
      default: dirty_mark3[word] = 1'b0;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && clear_i) begin
      for (int i = 0; i < Pages; i++) shadow0[i] = '0;
      for (int i = 0; i < Words0; i++) shadow1[i] = '0;
      for (int i = 0; i < Words1; i++) shadow2[i] = '0;
      for (int i = 0; i < Words2; i++) shadow3[i] = '0;
      shadow_top = '0;
      for (int l = 0; l < Levels; l++) begin
        while (dirty[l].size() > 0) begin
          unmark(l, dirty[l].pop_front());
        end
      end
    end else if (rst_ni && !clearing) begin
      if (walk_start) begin
        for (int l = 0; l < Levels; l++) begin
          while (dirty[l].size() > 0) begin
            int   word;
            key_t best;
            word = dirty[l].pop_front();
            unmark(l, word);
            best = '0;
            for (int i = 0; i < Lanes; i++) begin
              if (word * Lanes + i < entries(l) && child(l, word * Lanes + i) > best) begin
                best = child(l, word * Lanes + i);
              end
            end
            a_refreshed :
            assert (parent(l, word) == best)
            else
              $error(
                  "level %0d word %0d holds %h above, children give %h",
                  l,
                  word,
                  parent(
                      l, word
                  ),
                  best
              );
          end
        end
      end
      if (level_wr_valid[0]) begin
        shadow0[int'(write_q.page)] = write_q.key;
        mark(0, int'(write_q.page) / Lanes);
      end
      if (level_up_valid[0]) begin
        shadow1[int'(level_up_word[0])] = level_up_key[0];
        mark(1, int'(level_up_word[0]) / Lanes);
      end
      if (level_up_valid[1]) begin
        shadow2[int'(level_up_word[1])] = level_up_key[1];
        mark(2, int'(level_up_word[1]) / Lanes);
      end
      if (level_up_valid[2]) begin
        shadow3[int'(level_up_word[2])] = level_up_key[2];
        mark(3, int'(level_up_word[2]) / Lanes);
      end
      if (level_up_valid[3]) begin
        shadow_top = level_up_key[3];
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  // a register whose reset was low from the start of simulation takes its reset value
  // only at the first clock edge, so the check waits for that edge
  /* verilator lint_off PROCASSINIT */
  // the initial value is what the check needs
  logic reset_edge_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) reset_edge_q <= !rst_ni;

  a_reset_closed: assert property (@(posedge clk_i)
    !rst_ni && reset_edge_q |-> !upd_ready_o && !walk_ready_o);
  a_walk_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_state_q == WalkCapture && !clear_i && !discard_i && top_q != '0
      |-> $onehot(walk_match));
  a_leaf_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({write_valid_q, walk_leaf_read, dbg_leaf_read}));
  a_read_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(walk_read && dbg_level_read));
  a_walk_read_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_read |-> walk_state_q inside {WalkWait, WalkPick});
  a_dbg_read_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_level_read |-> walk_state_q == WalkIdle);
  a_sample_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o && !sample_ready_i && !clear_i |=> sample_valid_o && $stable(sample_o));
  a_sample_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o |-> !$isunknown(sample_o));
  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({upd_valid_i, walk_valid_i, sample_ready_i, clear_i,
                 discard_i, dbg_req_valid_i, upd_ready_o, walk_ready_o, sample_valid_o,
                 dbg_rsp_valid_o, busy_o}));
  a_no_upd_while_walking: assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_i && walk_state_q != WalkIdle |-> discard_i || !upd_ready_o);
  // verilog_format: on
`endif

endmodule
