// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_bits #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type block_word_t = logic,
    parameter type cube_item_t = logic,
    localparam int unsigned CubeBits = CFG.cube_bits,
    localparam int unsigned Queries = 1 << CFG.tag_bits,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned AxisBits = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic [2:0][3:0] shift_i,
    input logic [2:0][1:0] block_bits_i,
    input logic [63:0][2:0][2:0] bit_offset_i,
    input hfps_pkg::coord_t [Queries-1:0] center_i,
    input hfps_pkg::dist_t [Queries-1:0] bound_i,
    input logic [Queries-1:0][2:0][AxisBits-1:0] center_cube_i,
    input logic [Queries-1:0][CubeBits-1:0] center_code_i,
    input logic block_valid_i,
    output logic block_ready_o,
    input block_word_t block_i,
    output logic cube_valid_o,
    input logic cube_ready_i,
    output cube_item_t cube_o,
    output logic busy_o
);

  import hfps_pkg::*;

  localparam int unsigned RingBits = 8;
  localparam int unsigned CubeDepth = 10;
  localparam int unsigned CubeCountBits = $clog2(CubeDepth + 1);

  typedef logic [TagBits-1:0] qtag_t;

  typedef struct packed {
    qtag_t                    tag;
    logic                     marker;
    logic                     last;
    logic                     ring_scan;
    logic [RingBits-1:0]      ring;
    logic [CubeBits-1:0]      code;
    logic [2:0][AxisBits-1:0] cube;
  } scan_cube_t;

  typedef struct packed {
    scan_cube_t    cube;
    logic exclude;
  } cube_test_t;

  // bit scan
  logic scan_valid_q;
  block_word_t scan_q;
  logic single_q;
  logic [5:0] low_index;
  logic [2:0][2:0] low_offset;
  logic [63:0] word_rest;
  logic scan_done;
  logic scan_emit;
  logic scan_load;
  logic cube_credit;
  logic cube_credit_q;
  logic [CubeCountBits:0] cube_held;
  logic cube_drop;
  logic cube_pop;
  logic [2:0] credit_step;
  logic [2:0][AxisBits-1:0] scan_cube;
  logic e_valid_q;
  scan_cube_t e_q;

  // cube test
  cube_test_t cube_test;
  coord_t cube_lo;
  coord_t cube_hi;
  logic ct_valid_q;
  cube_test_t ct_item_q;
  coord_t ct_lo_q;
  coord_t ct_hi_q;
  coord_t ct_center_q;
  dist_t ct_bound_q;
  logic co_valid;
  cube_test_t co_item;
  logic co_pass;
  logic co_edge;
  logic cube_push;
  logic cube_fifo_push;
  cube_item_t cube_push_data;
  logic [CubeCountBits-1:0] cube_inflight_q;
  logic cube_out_valid;
  cube_item_t cube_out;
  logic [CubeCountBits-1:0] cube_count;
  logic cube_room;

  // set where any lower bit is set, as a prefix tree, because the borrow chain of x - 1 was the
  // slowest path of the scan
  function automatic logic [7:0] below_any(logic [7:0] value);
    logic [7:0] prefix;
    prefix = value;
    prefix = prefix | (prefix << 1);
    prefix = prefix | (prefix << 2);
    prefix = prefix | (prefix << 4);
    return prefix << 1;
  endfunction

  // exactly one bit set, from the bytes that hold any bit and the bytes that hold at most one
  function automatic logic one_bit(logic [63:0] word);
    logic [7:0] group_any;
    logic [7:0] group_single;
    for (int g = 0; g < 8; g++) begin
      group_any[g] = |word[8*g+:8];
      group_single[g] = (word[8*g+:8] & below_any(word[8*g+:8])) == '0;
    end
    return ((group_any & below_any(group_any)) == '0) && ((group_any & group_single) != '0);
  endfunction

  // lowest occupied cube of the word, in two levels of eight; each byte is decoded on its own and
  // the lowest occupied byte picks its result, which keeps the byte select off the decode
  always_comb begin
    logic [7:0] group_any;
    logic [7:0] group_first;
    logic [2:0] group;
    logic [2:0] bit_in_group;
    logic [63:0] first_bit;
    logic [63:0] rest_bits;
    for (int g = 0; g < 8; g++) begin
      logic [7:0] byte_bits;
      byte_bits = scan_q.word[8*g+:8];
      group_any[g] = |byte_bits;
      first_bit[8*g+:8] = byte_bits & ~below_any(byte_bits);
      rest_bits[8*g+:8] = byte_bits & below_any(byte_bits);
    end
    group_first = group_any & ~below_any(group_any);
    group = '0;
    bit_in_group = '0;
    for (int g = 0; g < 8; g++) begin
      if (group_first[g]) begin
        group = group | 3'(g);
      end
      for (int i = 0; i < 8; i++) begin
        if (group_first[g] && first_bit[8*g+i]) begin
          bit_in_group = bit_in_group | 3'(i);
        end
      end
    end
    low_index = {group, bit_in_group};

    // the lowest bit is cleared within its byte, which avoids decoding the full index
    for (int g = 0; g < 8; g++) begin
      word_rest[8*g+:8] = group_first[g] ? rest_bits[8*g+:8] : scan_q.word[8*g+:8];
    end

    // in-block offsets of the lowest bit, selected by its one-hot flag
    low_offset = '0;
    for (int c = 0; c < 64; c++) begin
      if (group_first[c/8] && first_bit[c]) begin
        low_offset = low_offset | bit_offset_i[c];
      end
    end
  end

  // cube coordinates of the bit
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      scan_cube[a] = (scan_q.block[a] << block_bits_i[a]) | AxisBits'(low_offset[a]);
    end
  end

  // The credit is registered from the next count of cubes in the test and the queue. The sum and
  // its compares come from registers, and the scan and the two ways out only select one, to keep
  // the queue count off the scanner's ready.
  assign cube_held = (CubeCountBits + 1)'(cube_count) + (CubeCountBits + 1)'(cube_inflight_q);
  assign cube_drop = co_valid && !cube_fifo_push;
  assign cube_pop = cube_out_valid && cube_ready_i;
  assign credit_step = {scan_emit, cube_drop, cube_pop};
  assign cube_credit = cube_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cube_credit_q <= 1'b1;
    end else if (flush_i) begin
      cube_credit_q <= 1'b1;
    end else begin
      unique case (credit_step)
        3'b100: cube_credit_q <= cube_held < (CubeCountBits + 1)'(CubeDepth - 1);
        3'b000, 3'b110, 3'b101: cube_credit_q <= cube_held < (CubeCountBits + 1)'(CubeDepth);
        3'b010, 3'b001, 3'b111: cube_credit_q <= cube_held < (CubeCountBits + 1)'(CubeDepth + 1);
        default: cube_credit_q <= cube_held < (CubeCountBits + 1)'(CubeDepth + 2);
      endcase
    end
  end

  // the scan steps on through a flush, which empties the stages behind it anyway
  assign scan_emit = scan_valid_q && cube_credit;
  // whether the word holds its last bit is registered with the word, which keeps the bit scan off
  // the load of the next word and off the block unit's queue
  assign scan_done = scan_q.marker || single_q;
  assign scan_load = !scan_valid_q || (scan_emit && scan_done);
  assign block_ready_o = scan_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
      e_valid_q    <= 1'b0;
    end else if (flush_i) begin
      scan_valid_q <= 1'b0;
      e_valid_q    <= 1'b0;
    end else begin
      if (scan_load) begin
        scan_valid_q <= block_valid_i;
      end
      e_valid_q <= scan_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_load && block_valid_i) begin
      scan_q   <= block_i;
      single_q <= one_bit(block_i.word);
    end else if (scan_emit) begin
      scan_q.word <= word_rest;
      single_q    <= one_bit(word_rest);
    end
    if (scan_emit) begin
      e_q.tag       <= scan_q.tag;
      e_q.marker    <= scan_q.marker;
      e_q.last      <= scan_q.last;
      e_q.ring_scan <= scan_q.ring_scan;
      e_q.ring      <= scan_q.ring;
      e_q.code      <= {scan_q.word_addr, low_index};
      e_q.cube      <= scan_cube;
    end
  end

  // exact cube test, as the mask already keeps ring cubes to their shell
  always_comb begin
    logic [15:0] lo[3];
    logic [15:0] hi[3];
    for (int a = 0; a < 3; a++) begin
      lo[a] = 16'(e_q.cube[a]) << shift_i[a];
      hi[a] = lo[a] | ((16'(1) << shift_i[a]) - 16'(1));
    end
    cube_lo = '{z: ZBits'(lo[2]), y: YBits'(lo[1]), x: XBits'(lo[0])};
    cube_hi = '{z: ZBits'(hi[2]), y: YBits'(hi[1]), x: XBits'(hi[0])};
    cube_test.cube = e_q;
    cube_test.exclude = (e_q.code == center_code_i[e_q.tag]);
  end

  // the cube range and the query fields are registered ahead of the test
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_valid_q <= 1'b0;
    end else if (flush_i) begin
      ct_valid_q <= 1'b0;
    end else begin
      ct_valid_q <= e_valid_q;
    end
  end

  // loaded in every cycle, as ct_valid_q qualifies them, which keeps e_valid_q's load small
  always_ff @(posedge clk_i) begin
    ct_item_q   <= cube_test;
    ct_lo_q     <= cube_lo;
    ct_hi_q     <= cube_hi;
    ct_center_q <= center_i[e_q.tag];
    ct_bound_q  <= bound_i[e_q.tag];
  end

  hfps_cube_mindist #(
      .payload_t(cube_test_t)
  ) u_cube_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   (ct_valid_q),
      .in_payload_i (ct_item_q),
      .center_i     (ct_center_q),
      .lo_i         (ct_lo_q),
      .hi_i         (ct_hi_q),
      .bound_i      (ct_bound_q),
      .out_valid_o  (co_valid),
      .out_payload_o(co_item),
      .out_pass_o   (co_pass),
      .out_edge_o   (co_edge)
  );

  // the center cube of a ball is requested on its own path
  assign cube_push = co_valid && !flush_i && (co_item.cube.marker || (co_pass
      && (co_item.cube.ring_scan || !co_item.exclude)));

  always_comb begin
    cube_push_data.tag = co_item.cube.tag;
    cube_push_data.marker = co_item.cube.marker;
    cube_push_data.last = co_item.cube.last;
    cube_push_data.code = co_item.cube.code;
    cube_push_data.cube = co_item.cube.cube;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cube_inflight_q <= '0;
    end else if (flush_i) begin
      cube_inflight_q <= '0;
    end else begin
      cube_inflight_q <= cube_inflight_q + CubeCountBits'(scan_emit) - CubeCountBits'(co_valid);
    end
  end

  assign cube_fifo_push = cube_push && !(!cube_out_valid && cube_ready_i);

  hfps_fifo #(
      .T    (cube_item_t),
      .DEPTH(CubeDepth)
  ) u_cube_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cube_fifo_push),
      .in_ready_o (cube_room),
      .in_data_i  (cube_push_data),
      .out_valid_o(cube_out_valid),
      .out_ready_i(cube_ready_i),
      .out_data_o (cube_out),
      .count_o    (cube_count)
  );

  assign cube_valid_o = cube_out_valid || cube_push;
  assign cube_o = cube_out_valid ? cube_out : cube_push_data;

  assign busy_o = scan_valid_q || e_valid_q || (cube_inflight_q != '0) || (cube_count != '0);

`ifndef SYNTHESIS
  logic [AxisBits-1:0] ring_distance;

  always_comb begin
    ring_distance = '0;
    for (int a = 0; a < 3; a++) begin
      logic [AxisBits-1:0] distance;
      if (co_item.cube.cube[a] >= center_cube_i[co_item.cube.tag][a]) begin
        distance = co_item.cube.cube[a] - center_cube_i[co_item.cube.tag][a];
      end else begin
        distance = center_cube_i[co_item.cube.tag][a] - co_item.cube.cube[a];
      end
      if (distance > ring_distance) begin
        ring_distance = distance;
      end
    end
  end

  a_cube_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cube_fifo_push |-> cube_room);
  a_cube_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cube_credit_q == (cube_held < (CubeCountBits + 1)'(CubeDepth)));
  a_block_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_i && !block_ready_o && !flush_i |=> flush_i || block_valid_i && $stable(
      block_i
  ));
  a_cube_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cube_valid_o && !cube_ready_i && !flush_i |=> flush_i || cube_valid_o && $stable(
      cube_o
  ));
  a_scan_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_valid_q && !scan_q.marker |-> single_q == one_bit(scan_q.word));
  a_scan_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_valid_q && !scan_q.marker && !flush_i |-> scan_q.word != '0);
  a_ring_shell :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    co_valid && co_item.cube.ring_scan && !co_item.cube.marker && !flush_i |->
      ring_distance == co_item.cube.ring);

  cp_cube_at_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    co_valid && !co_item.cube.marker && co_pass && co_edge);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
