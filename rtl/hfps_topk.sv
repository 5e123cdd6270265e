// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_topk #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type query_t = hfps_pkg::query_t,
    parameter type cand_t = hfps_pkg::cand_t,
    parameter type thresh_t = hfps_pkg::thresh_t,
    parameter type row_entry_t = hfps_pkg::row_entry_t,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned Queries = 1 << CFG.tag_bits
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     discard_i,
    output logic                     clear_busy_o,
    input  logic                     qry_valid_i,
    // only tag and K used
    /* verilator lint_off UNUSEDSIGNAL */
    input  query_t                   qry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     cand_valid_i,
    output logic                     cand_ready_o,
    input  cand_t                    cand_i,
    input  logic                     fin_valid_i,
    output logic                     fin_ready_o,
    input  logic       [TagBits-1:0] fin_tag_i,
    output thresh_t                  thresh_o,
    output logic                     row_valid_o,
    input  logic                     row_ready_i,
    output row_entry_t               row_o,
    output logic                     busy_o
);

  import hfps_pkg::*;

  localparam int unsigned Cells = CFG.k_max;
  localparam int unsigned KWidth = $clog2(CFG.k_max + 1);

  typedef logic [TagBits-1:0] sel_tag_t;

  typedef enum logic [1:0] {
    FinIdle,
    FinDrain,
    FinEmit
  } fin_state_e;

  // candidate input stage
  logic cand_valid_q;
  sel_tag_t cand_tag_q;
  key_t cand_key_q;

  // selector state
  logic [Queries-1:0] open_q;
  logic [KWidth-1:0] k_q[Queries];
  logic [Cells-1:0] kth_select_q[Queries];
  logic [Queries-1:0] alloc;
  logic [Queries-1:0] alloc_q;
  logic [KWidth-1:0] alloc_k_q;
  logic clear_q;
  logic [Queries-1:0] chain_flush;
  logic [Queries-1:0] chain_in_valid;
  logic [Queries-1:0] chain_shift;
  logic [Queries-1:0] head_valid;
  key_t head_key[Queries];
  logic [Queries-1:0] kth_valid;
  key_t kth_key[Queries];
  logic [Queries-1:0] moving;
  logic moving_q;

  // threshold registers
  logic [Queries-1:0] thresh_valid_q;
  key_t thresh_key_q[Queries];

  // drain and row output
  fin_state_e fin_state_q;
  sel_tag_t fin_tag_q;
  logic [Queries-1:0] emit_tag_q;
  logic [KWidth-1:0] pos_q;
  logic [IdxBits-1:0] first_index_q;
  logic row_valid_q;
  logic row_spare_valid_q;
  row_entry_t row_q;
  row_entry_t row_spare_q;
  logic drained;
  logic emit;
  logic pop;
  logic last_entry;
  logic [IdxBits-1:0] emit_index;
  logic fin_take;

  assign cand_ready_o = 1'b1;
  assign clear_busy_o = clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= cand_valid_i && !discard_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      cand_tag_q <= cand_i.tag;
      cand_key_q <= cand_i.key;
    end
  end

  // allocation, registered before it reaches the chains, as the query and clear come
  // straight from the sequencer's state decode
  always_comb begin
    alloc = '0;
    if (qry_valid_i && !clear_i) begin
      alloc[qry_i.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q   <= '0;
      alloc_k_q <= '0;
      clear_q   <= 1'b0;
    end else begin
      alloc_q <= alloc;
      clear_q <= clear_i;
      if (qry_valid_i) begin
        alloc_k_q <= qry_i.k;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int t = 0; t < Queries; t++) begin
        k_q[t]          <= '0;
        kth_select_q[t] <= '0;
      end
    end else if (clear_i || clear_q) begin
      open_q <= '0;
    end else begin
      for (int t = 0; t < Queries; t++) begin
        if (alloc_q[t]) begin
          open_q[t] <= 1'b1;
          k_q[t]    <= alloc_k_q;
          for (int c = 0; c < Cells; c++) begin
            kth_select_q[t][c] <= (KWidth'(c + 1) == alloc_k_q);
          end
        end else if (fin_take && fin_tag_i == sel_tag_t'(t)) begin
          open_q[t] <= 1'b0;
        end
      end
    end
  end

  // one chain per tag
  for (genvar t = 0; t < Queries; t++) begin : g_sel
    assign chain_flush[t] = clear_q || alloc_q[t];
    assign chain_in_valid[t] = cand_valid_q && (cand_tag_q == sel_tag_t'(t));
    assign chain_shift[t] = emit_tag_q[t] && !row_spare_valid_q;

    hfps_topk_chain #(
        .CELLS   (Cells),
        .KEY_BITS(KeyBits)
    ) u_chain (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (chain_flush[t]),
        .in_valid_i  (chain_in_valid[t]),
        .in_key_i    (cand_key_q),
        .next_key_i  (cand_i.key),
        .shift_i     (chain_shift[t]),
        .kth_select_i(kth_select_q[t]),
        .head_valid_o(head_valid[t]),
        .head_key_o  (head_key[t]),
        .kth_valid_o (kth_valid[t]),
        .kth_key_o   (kth_key[t]),
        .moving_o    (moving[t])
    );
  end

  // published k-th key
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_valid_q <= '0;
      for (int t = 0; t < Queries; t++) begin
        thresh_key_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < Queries; t++) begin
        thresh_valid_q[t] <= open_q[t] && kth_valid[t] && !alloc[t] && !alloc_q[t] && !clear_i
            && !(fin_take && fin_tag_i == sel_tag_t'(t));
        thresh_key_q[t] <= kth_valid[t] ? kth_key[t] : '0;
      end
    end
  end

  always_comb begin
    thresh_o = '0;
    for (int t = 0; t < Queries; t++) begin
      thresh_o.valid[t] = thresh_valid_q[t];
      thresh_o.key[t]   = thresh_key_q[t];
    end
  end

  // fin, drain and emit
  assign fin_ready_o = (fin_state_q == FinIdle) || discard_i;
  assign fin_take = fin_valid_i && fin_ready_o && !discard_i && !clear_i;
  assign drained = !moving[fin_tag_q] && !(cand_valid_q && cand_tag_q == fin_tag_q);
  assign emit = pop && !discard_i && !clear_i;

  // the chain shifts without looking at clear or discard, which empty it in any case. The shift
  // takes the emitting tag from a one-hot register, to keep the tag decode off its fan-out to
  // every held key.
  assign pop = (fin_state_q == FinEmit) && !row_spare_valid_q;
  assign last_entry = (pos_q == k_q[fin_tag_q] - KWidth'(1));

  // short row repeats first
  always_comb begin
    if (head_valid[fin_tag_q]) begin
      emit_index = head_key[fin_tag_q].nindex;
    end else if (pos_q == '0) begin
      emit_index = '0;
    end else begin
      emit_index = first_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_q <= FinIdle;
      fin_tag_q   <= '0;
      emit_tag_q  <= '0;
      pos_q       <= '0;
    end else if (clear_i || discard_i) begin
      fin_state_q <= FinIdle;
      emit_tag_q  <= '0;
    end else begin
      case (fin_state_q)
        FinIdle: begin
          if (fin_take) begin
            fin_tag_q   <= fin_tag_i;
            fin_state_q <= FinDrain;
          end
        end
        FinDrain: begin
          pos_q <= '0;
          if (drained && k_q[fin_tag_q] == '0) begin
            fin_state_q <= FinIdle;
          end else if (drained) begin
            fin_state_q <= FinEmit;
            emit_tag_q  <= Queries'(1) << fin_tag_q;
          end
        end
        FinEmit: begin
          if (emit) begin
            pos_q <= pos_q + KWidth'(1);
            if (last_entry) begin
              fin_state_q <= FinIdle;
              emit_tag_q  <= '0;
            end
          end
        end
        default: begin
          fin_state_q <= FinIdle;
          emit_tag_q  <= '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && pos_q == '0) begin
      first_index_q <= emit_index;
    end
  end

  // a row held by the output stalls the chain only once a second row waits behind it, so the
  // output's ready never reaches the chain's shift.
  row_entry_t row_new;

  assign row_new.tag   = fin_tag_q;
  assign row_new.pos   = pos_q;
  assign row_new.index = emit_index;
  assign row_new.last  = last_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q       <= 1'b0;
      row_spare_valid_q <= 1'b0;
      row_q             <= '0;
    end else if (clear_i || discard_i) begin
      row_valid_q       <= 1'b0;
      row_spare_valid_q <= 1'b0;
    end else if (!row_valid_q || row_ready_i) begin
      if (row_spare_valid_q) begin
        row_valid_q       <= 1'b1;
        row_spare_valid_q <= 1'b0;
        row_q             <= row_spare_q;
      end else if (emit) begin
        row_valid_q <= 1'b1;
        row_q       <= row_new;
      end else begin
        row_valid_q <= 1'b0;
      end
    end else if (emit) begin
      row_spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && row_valid_q && !row_ready_i) begin
      row_spare_q <= row_new;
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_o = row_q;

  // clock enable hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moving_q <= 1'b0;
    end else begin
      moving_q <= |moving || cand_valid_q;
    end
  end

  assign busy_o = cand_valid_q || (|moving) || moving_q || (fin_state_q != FinIdle) || row_valid_q
      || row_spare_valid_q || (|alloc_q) || clear_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_row_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o && !row_ready_i && !discard_i && !clear_i |=> row_valid_o && $stable(
      row_o
  ));
  a_cand_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_i && !discard_i && !clear_i |-> open_q[cand_i.tag] && !alloc[cand_i.tag] && !alloc_q[cand_i.tag]);
  a_fin_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fin_take |-> open_q[fin_tag_i]);
  a_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qry_valid_i && fin_state_q != FinIdle && !discard_i && !clear_i |-> qry_i.tag != fin_tag_q);
  a_row_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o |-> row_o.last == (row_o.pos == k_q[row_o.tag] - KWidth'(1)));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cand_valid_i, fin_valid_i, qry_valid_i, row_ready_i, clear_i, discard_i}
  ));

  cp_topk_k1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o && row_ready_i && row_o.last && k_q[row_o.tag] == KWidth'(1));
  cp_topk_k64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o && row_ready_i && row_o.last && k_q[row_o.tag] == KWidth'(64));
  // verilog_format: on
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
