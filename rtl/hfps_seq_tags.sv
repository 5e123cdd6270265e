// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_tags #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type qdone_t = hfps_pkg::qdone_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  hfps_seq_pkg::state_e                    state_i,
    input  logic                                    fatal_i,
    input  logic                                    discard_i,
    input  logic                                    job_take_i,
    input  logic                                    job_start_i,
    input  logic                                    qry_load_i,
    input  logic                                    qry_valid_i,
    input  logic                                    out_cmd_take_i,
    input  logic                                    fin_wait_i,
    input  logic                                    fin_ready_i,
    input  logic                                    qdone_valid_i,
    input  qdone_t                                  qdone_i,
    input  logic                                    retire_valid_i,
    input  logic                 [CFG.tag_bits-1:0] retire_tag_i,
    output logic                 [CFG.tag_bits-1:0] next_tag_o,
    output logic                                    next_busy_o,
    output logic                                    next_busy_next_o,
    output logic                                    cur_complete_o,
    output logic                 [CFG.tag_bits-1:0] fin_tag_o,
    output logic                                    fin_complete_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  localparam int unsigned TagW = CFG.tag_bits;
  localparam int unsigned Tags = 1 << CFG.tag_bits;
  localparam int unsigned PageCountBits = CFG.page_bits + 1;

  typedef logic [TagW-1:0] seq_tag_t;

  seq_tag_t                               next_tag_q;
  seq_tag_t                               cur_tag_q;
  seq_tag_t                               fin_tag_q;
  logic     [Tags-1:0]                    tag_busy_q;
  logic     [Tags-1:0]                    tag_qdone_q;
  logic     [Tags-1:0][PageCountBits-1:0] tag_pages_q;
  logic     [Tags-1:0][PageCountBits-1:0] tag_retires_q;
  logic     [Tags-1:0]                    tag_complete;
  logic     [Tags-1:0]                    tag_release;
  logic                                   fin_step;

  // query tags and counts
  for (genvar t = 0; t < Tags; t++) begin : g_tag
    logic                     qdone_hit;
    logic                     retire_hit;
    logic [PageCountBits-1:0] pages_next;
    logic [PageCountBits-1:0] retires_next;
    logic [PageCountBits-1:0] retires_inc_q;
    logic                     load_q;

    // early completion
    // the retire count keeps its successor, so no adder follows the retire input
    assign qdone_hit = qdone_valid_i && (qdone_i.tag == seq_tag_t'(t));
    assign retire_hit = retire_valid_i && (retire_tag_i == seq_tag_t'(t));
    assign pages_next = qdone_hit ? qdone_i.pages : tag_pages_q[t];
    assign retires_next = retire_hit ? retires_inc_q : tag_retires_q[t];
    assign tag_complete[t] = tag_busy_q[t] && (tag_qdone_q[t] || qdone_hit)
                          && (retires_next == pages_next);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q[t]  <= 1'b0;
        tag_qdone_q[t] <= 1'b0;
        tag_pages_q[t] <= '0;
      end else if (job_take_i || (state_i == StDrainClear)) begin
        tag_busy_q[t]  <= 1'b0;
        tag_qdone_q[t] <= 1'b0;
      end else if (qry_load_i && (next_tag_q == seq_tag_t'(t))) begin
        tag_busy_q[t]  <= 1'b1;
        tag_qdone_q[t] <= 1'b0;
      end else begin
        if (tag_release[t]) begin
          tag_busy_q[t] <= 1'b0;
        end
        if (qdone_hit) begin
          tag_qdone_q[t] <= 1'b1;
          tag_pages_q[t] <= qdone_i.pages;
        end
      end
    end

    // the retire count restarts in the cycle after its query is issued, before any page of
    // the query can retire
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_q <= 1'b0;
        tag_retires_q[t] <= '0;
        retires_inc_q <= PageCountBits'(1);
      end else begin
        load_q <= qry_load_i && (next_tag_q == seq_tag_t'(t));
        if (load_q || job_start_i || (state_i == StDrainClear)) begin
          tag_retires_q[t] <= '0;
          retires_inc_q <= PageCountBits'(1);
        end else if (retire_hit) begin
          tag_retires_q[t] <= retires_inc_q;
          retires_inc_q <= retires_inc_q + 1'b1;
        end
      end
    end
  end

  assign fin_step = (state_i == StGroup) && fin_wait_i && fin_ready_i;

  always_comb begin
    tag_release = '0;
    if ((state_i == StIterate) && !qry_valid_i && tag_complete[cur_tag_q]) begin
      tag_release[cur_tag_q] = 1'b1;
    end
    if (fin_step) begin
      tag_release[fin_tag_q] = 1'b1;
    end
  end

  // tag pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag_q <= '0;
      cur_tag_q  <= '0;
      fin_tag_q  <= '0;
    end else begin
      if (qry_load_i) begin
        cur_tag_q  <= next_tag_q;
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (!fatal_i && (state_i == StGroupCmd) && out_cmd_take_i) begin
        fin_tag_q <= next_tag_q;
      end
      if (!fatal_i && fin_step) begin
        fin_tag_q <= fin_tag_q + 1'b1;
      end
    end
  end

  assign next_tag_o = next_tag_q;
  assign next_busy_o = tag_busy_q[next_tag_q];
  // holds only in the group states and without a query load
  assign next_busy_next_o = tag_busy_q[next_tag_q] && !(fin_step && (fin_tag_q == next_tag_q));
  assign cur_complete_o = tag_complete[cur_tag_q];
  assign fin_tag_o = fin_tag_q;
  assign fin_complete_o = tag_complete[fin_tag_q];

`ifndef SYNTHESIS
  a_retire_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !discard_i |-> !(tag_qdone_q[cur_tag_q] && tag_retires_q[cur_tag_q] > tag_pages_q[cur_tag_q]));
  a_qdone_known_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qdone_valid_i && !discard_i |-> tag_busy_q[qdone_i.tag]);
  a_retire_known_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i && !discard_i |-> tag_busy_q[retire_tag_i]);
  for (genvar t = 0; t < Tags; t++) begin : g_tag_check
    a_retires_inc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_tag[t].retires_inc_q == tag_retires_q[t] + 1'b1);
    a_no_retire_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_tag[t].load_q |-> !(retire_valid_i && retire_tag_i == seq_tag_t'(t))
                         && !(qdone_valid_i && qdone_i.tag == seq_tag_t'(t)));
  end
  a_next_busy_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !qry_load_i && (state_i == StGroupCmd || state_i == StGroup) |=> next_busy_o == $past(
      next_busy_next_o
  ));
  a_fps_one_query :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_i == StIterate || state_i == StWalk |-> $countones(
      tag_busy_q
  ) <= 1);
`endif

endmodule
