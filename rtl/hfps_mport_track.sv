module hfps_mport_track #(
    parameter  int unsigned ENTRIES   = 32,
    parameter  int unsigned ID_BITS   = 8,
    parameter  int unsigned ADDR_BITS = 40,
    localparam int unsigned IndexBits = $clog2(ENTRIES)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ins_valid_i,
    input  logic [  ID_BITS-1:0] ins_id_i,
    input  logic [ADDR_BITS-1:0] ins_addr_i,
    input  logic                 ret_valid_i,
    input  logic [  ID_BITS-1:0] ret_id_i,
    input  logic                 ret_last_i,
    output logic                 ins_ready_o,
    output logic                 ret_hit_o,
    output logic [ADDR_BITS-1:0] ret_addr_o,
    output logic                 empty_o
);

  localparam int unsigned TreeWidth = 1 << IndexBits;

  // per-id burst chains
  logic [  ENTRIES-1:0] valid_q;
  logic [  ENTRIES-1:0] head_q;
  logic [  ENTRIES-1:0] linked_q;
  logic [IndexBits-1:0] next_q          [ENTRIES];
  logic [  ID_BITS-1:0] id_q            [ENTRIES];
  logic [ADDR_BITS-1:0] addr_q          [ENTRIES];
  logic [  ENTRIES-1:0] match_q;

  logic [  ENTRIES-1:0] free_q;
  logic [IndexBits-1:0] free_index_q;
  logic                 free_found_q;
  logic [  ENTRIES-1:0] free_next;
  logic [IndexBits-1:0] free_index_next;
  logic                 free_found_next;
  logic [  ENTRIES-1:0] taken_fill;
  logic [  ENTRIES-1:0] free_hold;
  logic [  ENTRIES-1:0] free_fill;
  logic [IndexBits-1:0] free_index_hold;
  logic [IndexBits-1:0] free_index_fill;
  logic [  ENTRIES-1:0] tail;
  logic [  ENTRIES-1:0] hit;
  logic [  ENTRIES-1:0] release_entry;
  logic                 tail_kept;
  logic                 promote;
  logic [IndexBits-1:0] promote_index;

  // lowest set bit
  function automatic logic [ENTRIES-1:0] lowest_bit(logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [IndexBits-1:0] lowest_index(logic [ENTRIES-1:0] bits);
    logic [TreeWidth-1:0] found;
    logic [IndexBits-1:0] index [TreeWidth];
    found = TreeWidth'(bits);
    for (int unsigned i = 0; i < TreeWidth; i++) begin
      index[i] = '0;
    end
    for (int unsigned level = 0; level < IndexBits; level++) begin
      for (int unsigned i = 0; i < (TreeWidth >> (level + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : (index[2*i+1] | IndexBits'(1 << level));
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return found[0] ? index[0] : '0;
  endfunction

  // the free entry is chosen a cycle ahead, so a release shows up one cycle late.
  // It is searched from registers with and without this cycle's insert, and the
  // insert only selects, because it arrives late from the skid buffer
  assign taken_fill = valid_q | free_q;
  assign free_hold = lowest_bit(~valid_q);
  assign free_fill = lowest_bit(~taken_fill);
  assign free_index_hold = lowest_index(~valid_q);
  assign free_index_fill = lowest_index(~taken_fill);
  assign free_next = ins_valid_i ? free_fill : free_hold;
  assign free_index_next = ins_valid_i ? free_index_fill : free_index_hold;
  assign free_found_next = ins_valid_i ? (taken_fill != '1) : (valid_q != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
      free_index_q <= '0;
      free_found_q <= 1'b1;
    end else begin
      free_q       <= free_next;
      free_index_q <= free_index_next;
      free_found_q <= free_found_next;
    end
  end

  // id match
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      tail[i] = valid_q[i] && !linked_q[i] && (id_q[i] == ins_id_i);
      hit[i] = ret_valid_i && valid_q[i] && head_q[i] && (id_q[i] == ret_id_i);
      release_entry[i] = hit[i] && ret_last_i;
    end
  end

  assign tail_kept = |(tail & ~release_entry);

  // successor of a released head
  always_comb begin
    promote = 1'b0;
    promote_index = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (release_entry[i] && linked_q[i]) begin
        promote = 1'b1;
        promote_index = promote_index | next_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      head_q   <= '0;
      linked_q <= '0;
      match_q  <= '0;
    end else begin
      match_q <= hit;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (release_entry[i]) begin
          valid_q[i]  <= 1'b0;
          head_q[i]   <= 1'b0;
          linked_q[i] <= 1'b0;
        end
        if (ins_valid_i && tail[i] && !release_entry[i]) begin
          linked_q[i] <= 1'b1;
        end
        if (promote && (promote_index == IndexBits'(i))) begin
          head_q[i] <= 1'b1;
        end
        if (ins_valid_i && free_q[i]) begin
          valid_q[i]  <= 1'b1;
          head_q[i]   <= !tail_kept;
          linked_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (ins_valid_i && tail[i] && !release_entry[i]) begin
        next_q[i] <= free_index_q;
      end
      if (ins_valid_i && free_q[i]) begin
        id_q[i]   <= ins_id_i;
        addr_q[i] <= ins_addr_i;
      end
    end
  end

  // the matched entry is released at the earliest at the end of this cycle
  // and reused one cycle later, so its address is still intact here
  always_comb begin
    ret_addr_o = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      ret_addr_o = ret_addr_o | ({ADDR_BITS{match_q[i]}} & addr_q[i]);
    end
  end

  assign ins_ready_o = free_found_q;
  assign ret_hit_o = |hit;
  assign empty_o = (valid_q == '0);

`ifndef SYNTHESIS
  // verilog_format: off
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) $onehot0(hit));
  a_tail_onehot :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) ins_valid_i |-> $onehot0(tail));
  a_insert_room :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) ins_valid_i |-> free_found_q);
  a_free_entry :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) free_found_q |-> $onehot(
      free_q
  ) && ((free_q & valid_q) == '0) && free_q[free_index_q]);
  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) (head_q & ~valid_q) == '0);
  a_linked_valid :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) (linked_q & ~valid_q) == '0);
  a_promote_valid :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    promote |-> valid_q[promote_index] && !head_q[promote_index]);
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    !$isunknown({ins_valid_i, ret_valid_i}));
  // verilog_format: on
`endif

endmodule
