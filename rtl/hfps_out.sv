module hfps_out #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type cmd_t = hfps_pkg::out_cmd_t,
    parameter type out_sample_t = hfps_pkg::out_sample_t,
    parameter type row_entry_t = hfps_pkg::row_entry_t,
    parameter type cpl_t = hfps_pkg::cpl_t,
    parameter type wr_req_t = hfps_pkg::wr_req_t,
    parameter type wr_dat_t = hfps_pkg::wr_dat_t,
    parameter type wr_rsp_t = hfps_pkg::wr_rsp_t
) (
    input  logic                            clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            discard_i,
    input  logic                            cmd_valid_i,
    output logic                            cmd_ready_o,
    input  cmd_t                            cmd_i,
    input  logic                            smp_valid_i,
    output logic                            smp_ready_o,
    input  out_sample_t                     smp_i,
    input  logic                            row_valid_i,
    output logic                            row_ready_o,
    input  row_entry_t                      row_i,
    input  logic                            cpl_valid_i,
    output logic                            cpl_ready_o,
    input  cpl_t                            cpl_i,
    input  logic        [CFG.addr_bits-1:0] cpl_addr_i,
    output logic                            cpl_done_o,
    output logic                            cpl_err_o,
    output logic        [              1:0] cpl_resp_o,
    output logic                            wr_req_valid_o,
    input  logic                            wr_req_ready_i,
    output wr_req_t                         wr_req_o,
    output logic                            wr_dat_valid_o,
    input  logic                            wr_dat_ready_i,
    output wr_dat_t                         wr_dat_o,
    input  logic                            wr_rsp_valid_i,
    input  wr_rsp_t                         wr_rsp_i,
    output logic                            busy_o
);

  import hfps_pkg::*;

  localparam int unsigned AddrW = CFG.addr_bits;
  localparam int unsigned DataW = CFG.data_bits;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrBits = AddrW - BeatShift;
  localparam int unsigned RingSlotBits = LenBits;
  localparam int unsigned AddrLowBits = 16;
  localparam int unsigned RingDepth = 1 << RingSlotBits;
  localparam int unsigned RingCountBits = RingSlotBits + 1;
  localparam int unsigned FillBits = 4;
  localparam int unsigned OutstandingBits = 8;

  // stream rings
  localparam int unsigned StreamIndex = 0;
  localparam int unsigned StreamCoord = 1;
  localparam int unsigned StreamGroup = 2;
  localparam int unsigned Streams = 3;
  localparam int unsigned StreamBits = 2;
  localparam int unsigned RamDepth = Streams * RingDepth;
  localparam int unsigned RamAddrBits = StreamBits + RingSlotBits;
  localparam int unsigned ElemMaxBits = 64;

  localparam logic [LidBits-1:0] DataId = LidBits'(0);
  localparam logic [LidBits-1:0] CplId = LidBits'(1);

  localparam int unsigned BurstFifoDepth = 4;
  localparam int unsigned BurstCountBits = $clog2(BurstFifoDepth + 1);
  localparam int unsigned DataFifoDepth = 4;
  localparam int unsigned SkidDepth = 4;
  localparam int unsigned SkidCountBits = $clog2(SkidDepth + 1);
  localparam int unsigned BackDepth = SkidDepth - 1;
  localparam int unsigned BackCountBits = $clog2(BackDepth + 1);

  typedef logic [BeatAddrBits-1:0] beat_addr_t;

  typedef struct packed {
    logic [StreamBits-1:0] stream;
    beat_addr_t            addr;
    logic [LenBits-1:0]    len;
    logic                  final_burst;
  } burst_t;

  typedef struct packed {
    logic [StreamBits-1:0] stream;
    logic [LenBits-1:0]    len;
    logic                  final_burst;
  } burst_end_t;

  typedef enum logic [1:0] {
    CplIdle,
    CplAddr,
    CplData,
    CplResp
  } cpl_state_e;

  // job state
  logic                                                 job_open;
  logic        [      CountBits-1:0]                    last_index_q;
  logic        [          KBits-1:0]                    last_pos_q;
  logic signed [               15:0]                    ox_q;
  logic signed [               15:0]                    oy_q;
  logic signed [               15:0]                    oz_q;
  logic        [                7:0]                    ox_up_q;
  logic        [                7:0]                    oy_up_q;
  logic        [                7:0]                    oz_up_q;
  logic        [      CountBits-1:0]                    smp_count_q;
  logic        [      CountBits-1:0]                    row_count_q;
  logic        [          KBits-1:0]                    row_pos_q;
  logic                                                 smp_open_q;
  logic                                                 row_open_q;

  logic                                                 cmd_take;
  logic                                                 cmd_load;
  logic                                                 cmd_ready_q;
  logic                                                 cpl_ready_q;
  logic                                                 smp_ready_q;
  logic                                                 row_ready_q;
  logic                                                 unit_rest;
  logic                                                 ready_settling;
  logic                                                 smp_open_next;
  logic                                                 smp_close;
  logic                                                 row_close;
  logic                                                 row_open_next;
  logic                                                 idle;

  // beat assembly
  logic        [        Streams-1:0][        DataW-1:0] beat_q;
  logic        [        Streams-1:0][     FillBits-1:0] fill_q;
  logic        [        Streams-1:0]                    full_q;
  logic        [        Streams-1:0]                    last_q;
  logic        [        Streams-1:0][ BeatAddrBits-1:0] addr_q;
  logic        [        Streams-1:0]                    low_full_q;
  logic        [        Streams-1:0]                    slot_end_q;
  logic        [        Streams-1:0][ BeatAddrBits-1:0] burst_addr_q;
  logic        [        Streams-1:0][      LenBits-1:0] burst_len_q;
  logic        [        Streams-1:0][RingCountBits-1:0] ring_count_q;
  logic        [        Streams-1:0]                    ring_room_q;
  logic        [        Streams-1:0][    BeatBytes-1:0] tail_strb_q;

  logic        [        Streams-1:0]                    elem_push;
  logic        [        Streams-1:0][  ElemMaxBits-1:0] elem_data;
  logic        [        Streams-1:0]                    elem_final;
  logic        [        Streams-1:0]                    beat_done;
  logic        [        Streams-1:0]                    full_next;
  logic        [        Streams-1:0]                    closes;
  logic        [        Streams-1:0]                    request;
  logic        [        Streams-1:0]                    grant;
  logic        [        Streams-1:0]                    ring_read;
  logic        [        Streams-1:0][ BeatAddrBits-1:0] addr_init;

  logic                                                 smp_take;
  logic                                                 row_take;

  // beat RAM
  logic        [        Streams-1:0]                    write_q;
  logic        [    RamAddrBits-1:0]                    write_slot_q;
  logic                                                 ram_we;
  logic        [    RamAddrBits-1:0]                    ram_waddr;
  logic        [          DataW-1:0]                    ram_wdata;
  logic                                                 ram_re;
  logic        [    RamAddrBits-1:0]                    ram_raddr;
  logic        [          DataW-1:0]                    ram_rdata;

  // burst queue
  logic                                                 burst_push;
  burst_end_t                                           burst_new;
  logic                                                 burst_in_ready;
  logic                                                 burst_stage_valid_q;
  burst_end_t                                           burst_stage_q;
  burst_t                                               burst_staged;
  logic        [ BurstCountBits-1:0]                    burst_count;
  logic        [ BurstCountBits-1:0]                    burst_count_held;
  logic                                                 burst_room_q;
  logic                                                 burst_room;
  logic        [                1:0]                    room_step;
  logic                                                 burst_valid;
  logic                                                 burst_pop;
  burst_t                                               burst_head;
  logic                                                 aw_valid_q;
  burst_t                                               aw_q;
  logic                                                 aw_take;
  logic                                                 aw_load;
  logic                                                 data_in_ready;
  logic                                                 data_valid;
  logic                                                 data_pop;
  burst_t                                               data_head;
  logic        [        LenBits-1:0]                    beat_index_q;

  // read data to the port
  logic                                                 read_issue;
  logic                                                 read_q;
  logic        [      BeatBytes-1:0]                    read_strb_q;
  logic                                                 read_last_q;
  logic        [      BeatBytes-1:0]                    read_strb;
  wr_dat_t                                              skid_in;
  logic                                                 skid_valid;
  logic                                                 skid_pop;
  logic                                                 skid_load;
  logic                                                 skid_head_valid_q;
  wr_dat_t                                              skid_head_q;
  wr_dat_t     [      BackDepth-1:0]                    back_q;
  logic        [      BackDepth-1:0]                    back_write_q;
  logic        [      BackDepth-1:0]                    back_read_q;
  logic        [  BackCountBits-1:0]                    back_count_q;
  logic                                                 back_valid;
  logic                                                 back_push;
  logic                                                 back_pop;
  wr_dat_t                                              back_head;
  logic        [  BackCountBits-1:0]                    back_count;
  logic        [  SkidCountBits-1:0]                    skid_count;

  logic        [OutstandingBits-1:0]                    outstanding_q;
  logic                                                 data_rsp;

  // completion record
  cpl_state_e                                           cpl_state_q;
  // decoded phases of the record state, as registers, select the port outputs
  logic                                                 cpl_addr_phase_q;
  logic                                                 cpl_data_phase_q;
  wr_dat_t                                              cpl_word;
  logic        [          AddrW-1:0]                    cpl_addr_q;
  logic                                                 cpl_take;

  // idle and intake
  assign idle = !(|full_q) && !burst_stage_valid_q && !burst_valid && !aw_valid_q && !data_valid
             && !read_q && !skid_valid && (outstanding_q == '0) && (cpl_state_q == CplIdle);

  // stream open
  assign job_open = smp_open_q || row_open_q;
  assign cmd_ready_o = cmd_ready_q;
  assign cmd_take = cmd_valid_i && cmd_ready_o && !discard_i;
  assign cmd_load = cmd_valid_i && cmd_ready_q;

  assign smp_ready_o = smp_ready_q;
  assign smp_take = smp_valid_i && smp_ready_o && !discard_i;
  assign row_ready_o = row_ready_q;
  assign row_take = row_valid_i && row_ready_o && !discard_i;

  // registered readies
  // Each ready is loaded from the next state of what it waits for, and is set from the second
  // cycle of a discard. A stream takes no element into a beat in the cycle in which the beat is
  // granted, so that the grant stays off the ready.
  assign unit_rest = !job_open && idle && !cmd_take && !cpl_take;
  assign smp_close = smp_take && elem_final[StreamIndex];
  assign row_close = row_take && elem_final[StreamGroup];
  assign smp_open_next = !discard_i
                      && (cmd_take ? (cmd_i.mode == ModeFps) : (smp_open_q && !smp_close));
  assign row_open_next = !discard_i
                      && (cmd_take ? (cmd_i.mode != ModeFps) : (row_open_q && !row_close));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ready_q <= 1'b0;
      cpl_ready_q <= 1'b0;
      smp_ready_q <= 1'b0;
      row_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= discard_i || unit_rest;
      cpl_ready_q <= !discard_i && unit_rest;
      smp_ready_q <= discard_i || (smp_open_next && !full_next[StreamIndex]
                                   && !full_next[StreamCoord]);
      row_ready_q <= discard_i || (row_open_next && !full_next[StreamGroup]);
    end
  end

  assign elem_push[StreamIndex] = smp_take;
  assign elem_push[StreamCoord] = smp_take;
  assign elem_push[StreamGroup] = row_take;

  assign elem_data[StreamIndex] = ElemMaxBits'(smp_i.index);
  // The sample arrives late, so the offset add selects its upper byte by the lower carry. The
  // upper byte of each offset is also kept plus one. The upper sums are written bit by bit,
  // because synthesis otherwise shares one adder behind an operand select.
  function automatic logic [7:0] ripple_add(logic [7:0] left, logic [7:0] right);
    logic [7:0] sum;
    logic carry;
    carry = 1'b0;
    for (int b = 0; b < 8; b++) begin
      sum[b] = left[b] ^ right[b] ^ carry;
      carry  = (left[b] & right[b]) | (carry & (left[b] ^ right[b]));
    end
    return sum;
  endfunction

  function automatic logic [15:0] offset_add(logic [15:0] position, logic [15:0] offset,
                                             logic [7:0] offset_up);
    logic [8:0] low;
    logic [7:0] high_plain;
    logic [7:0] high_carry;
    low = {1'b0, position[7:0]} + {1'b0, offset[7:0]};
    high_plain = ripple_add(position[15:8], offset[15:8]);
    high_carry = ripple_add(position[15:8], offset_up);
    return {low[8] ? high_carry : high_plain, low[7:0]};
  endfunction

  assign elem_data[StreamCoord] = {
    16'd0,
    offset_add(16'(smp_i.pos.z), oz_q, oz_up_q),
    offset_add(16'(smp_i.pos.y), oy_q, oy_up_q),
    offset_add(16'(smp_i.pos.x), ox_q, ox_up_q)
  };
  assign elem_data[StreamGroup] = ElemMaxBits'(row_i.index);

  assign elem_final[StreamIndex] = (smp_count_q == last_index_q);
  assign elem_final[StreamCoord] = (smp_count_q == last_index_q);
  assign elem_final[StreamGroup] = row_i.last && (row_count_q == last_index_q);

  assign addr_init[StreamIndex] = BeatAddrBits'(cmd_i.sample_addr >> BeatShift);
  assign addr_init[StreamCoord] = BeatAddrBits'(cmd_i.coord_out_addr >> BeatShift);
  assign addr_init[StreamGroup] = BeatAddrBits'(cmd_i.group_addr >> BeatShift);

  // The job registers load on any command offered while the ready is high, also under discard,
  // to keep the discard off their enables. Streams are opened only by a command taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_index_q <= '0;
      last_pos_q <= '0;
      ox_q <= '0;
      oy_q <= '0;
      oz_q <= '0;
      ox_up_q <= '0;
      oy_up_q <= '0;
      oz_up_q <= '0;
    end else if (cmd_load) begin
      last_index_q <= cmd_i.m - 1'b1;
      last_pos_q <= cmd_i.k - 1'b1;
      ox_q <= cmd_i.ox;
      oy_q <= cmd_i.oy;
      oz_q <= cmd_i.oz;
      ox_up_q <= cmd_i.ox[15:8] + 1'b1;
      oy_up_q <= cmd_i.oy[15:8] + 1'b1;
      oz_up_q <= cmd_i.oz[15:8] + 1'b1;
    end
  end

  // element counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_count_q <= '0;
      row_count_q <= '0;
      row_pos_q   <= '0;
    end else if (cmd_load) begin
      smp_count_q <= '0;
      row_count_q <= '0;
      row_pos_q   <= '0;
    end else begin
      if (smp_take) begin
        smp_count_q <= smp_count_q + 1'b1;
      end
      if (row_take) begin
        row_pos_q <= row_i.last ? '0 : row_pos_q + 1'b1;
        if (row_i.last) begin
          row_count_q <= row_count_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_open_q <= 1'b0;
      row_open_q <= 1'b0;
    end else begin
      smp_open_q <= smp_open_next;
      row_open_q <= row_open_next;
    end
  end

  // the arbiter takes the discard a cycle late to keep the input off the queue data, and a beat
  // granted in that cycle only fills a free ring slot, since its burst is not queued
  logic discard_q;
  logic cmd_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q   <= 1'b0;
      cmd_taken_q <= 1'b0;
    end else begin
      discard_q   <= discard_i;
      cmd_taken_q <= cmd_take;
    end
  end

  // ram write arbitration
  // a burst closes at a 512-byte boundary, so it never crosses 4 KiB
  for (genvar s = 0; s < Streams; s++) begin : g_request
    assign closes[s]  = last_q[s] || slot_end_q[s];
    assign request[s] = full_q[s] && !discard_q && ring_room_q[s] && (!closes[s] || burst_room);
  end

  always_comb begin
    grant = '0;
    for (int s = 0; s < Streams; s++) begin
      if (request[s] && (grant == '0)) begin
        grant[s] = 1'b1;
      end
    end
  end

  always_comb begin
    burst_push = 1'b0;
    burst_new  = '0;
    for (int s = 0; s < Streams; s++) begin
      if (grant[s]) begin
        burst_push = closes[s];
        burst_new.stream = StreamBits'(s);
        burst_new.len = burst_len_q[s];
        burst_new.final_burst = last_q[s];
      end
    end
  end

  // ring write a cycle after the grant
  // A beat register is rewritten no earlier than at the end of the cycle after its grant, so it
  // still holds the beat then, and its burst is read from the ring four cycles after the grant
  // at the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      write_slot_q <= '0;
    end else begin
      write_q <= grant;
      for (int s = 0; s < Streams; s++) begin
        if (grant[s]) begin
          write_slot_q <= {StreamBits'(s), addr_q[s][RingSlotBits-1:0]};
        end
      end
    end
  end

  always_comb begin
    ram_we = 1'b0;
    ram_wdata = '0;
    for (int s = 0; s < Streams; s++) begin
      if (write_q[s]) begin
        ram_we = 1'b1;
        ram_wdata = beat_q[s];
      end
    end
  end

  assign ram_waddr = write_slot_q;

  // beat assembly per stream
  for (genvar s = 0; s < Streams; s++) begin : g_stream
    localparam int unsigned ElemBits = (s == StreamCoord) ? 64 : 32;
    localparam int unsigned ElemShift = $clog2(ElemBits / 8);
    localparam int unsigned Elems = DataW / ElemBits;

    logic [ FillBits-1:0] position;
    logic [BeatBytes-1:0] fill_strb;

    assign position = fill_q[s];
    assign beat_done[s] = elem_push[s] && ((position == FillBits'(Elems - 1)) || elem_final[s]);
    assign full_next[s] = !cmd_take && !discard_i && (beat_done[s] || (full_q[s] && !grant[s]));

    always_comb begin
      for (int b = 0; b < BeatBytes; b++) begin
        fill_strb[b] = (FillBits'(b >> ElemShift) < fill_q[s]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[s] <= '0;
        full_q[s] <= 1'b0;
        last_q[s] <= 1'b0;
      end else if (cmd_take) begin
        fill_q[s] <= '0;
        full_q[s] <= 1'b0;
        last_q[s] <= 1'b0;
      end else if (discard_i) begin
        fill_q[s] <= '0;
        full_q[s] <= 1'b0;
        last_q[s] <= 1'b0;
      end else begin
        if (grant[s]) begin
          fill_q[s] <= '0;
          full_q[s] <= 1'b0;
          last_q[s] <= 1'b0;
        end
        if (elem_push[s]) begin
          fill_q[s] <= position + 1'b1;
          if (beat_done[s]) begin
            full_q[s] <= 1'b1;
            last_q[s] <= elem_final[s];
          end
        end
      end
    end

    // beat address and burst length
    // These ignore the discard, because a discarded stream is opened again only by a command,
    // which loads them. A command offered under discard loads them too, to keep the discard
    // off their enables.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[s] <= '0;
        low_full_q[s] <= 1'b0;
        slot_end_q[s] <= 1'b0;
        burst_len_q[s] <= '0;
      end else if (cmd_load) begin
        addr_q[s] <= addr_init[s];
        low_full_q[s] <= (addr_init[s][AddrLowBits-1:0] == '1);
        slot_end_q[s] <= (addr_init[s][RingSlotBits-1:0] == '1);
        burst_len_q[s] <= '0;
      end else if (grant[s]) begin
        // the upper part takes a carry prepared a cycle ahead, to split the long increment
        addr_q[s][AddrLowBits-1:0] <= addr_q[s][AddrLowBits-1:0] + 1'b1;
        if (low_full_q[s]) begin
          addr_q[s][BeatAddrBits-1:AddrLowBits] <= addr_q[s][BeatAddrBits-1:AddrLowBits] + 1'b1;
        end
        low_full_q[s] <= (addr_q[s][AddrLowBits-1:0] == AddrLowBits'({AddrLowBits{1'b1}} - 1));
        // the last slot of the ring is also found a cycle ahead, to keep the compare off the grant
        slot_end_q[s] <= (addr_q[s][RingSlotBits-1:0] == RingSlotBits'({RingSlotBits{1'b1}} - 1));
        if (closes[s]) begin
          burst_len_q[s] <= '0;
        end else begin
          burst_len_q[s] <= burst_len_q[s] + 1'b1;
        end
      end
    end

    // ring fill
    // A discard leaves beats counted that are never read, and the count is cleared a cycle after
    // the next command, to keep the command off it. The ring is neither written nor read in
    // those two cycles, because the unit was idle when the command was taken.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_count_q[s] <= '0;
        ring_room_q[s]  <= 1'b1;
      end else if (cmd_taken_q) begin
        ring_count_q[s] <= '0;
        ring_room_q[s]  <= 1'b1;
      end else if (!discard_i) begin
        if (grant[s] && !ring_read[s]) begin
          ring_count_q[s] <= ring_count_q[s] + 1'b1;
          ring_room_q[s]  <= (ring_count_q[s] != RingCountBits'(RingDepth - 1));
        end else if (ring_read[s] && !grant[s]) begin
          ring_count_q[s] <= ring_count_q[s] - 1'b1;
          ring_room_q[s]  <= 1'b1;
        end
      end
    end

    // The burst address follows the beat address while no burst is open, so it is also right
    // in the cycle after a burst of one beat closes, when the staged burst reads it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        burst_addr_q[s] <= '0;
      end else if (burst_len_q[s] == '0) begin
        burst_addr_q[s] <= addr_q[s];
      end
    end

    // a grant never meets a command, so this follows the grant alone
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_strb_q[s] <= '0;
      end else if (grant[s] && last_q[s]) begin
        tail_strb_q[s] <= fill_strb;
      end
    end

    // beat data needs no reset
    always_ff @(posedge clk_i) begin
      if (elem_push[s] && !discard_i) begin
        beat_q[s][ElemBits*position+:ElemBits] <= elem_data[s][ElemBits-1:0];
      end
    end
  end

  hfps_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(DataW)
  ) u_ring (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // burst staging register
  // The room for a closing beat is registered from the next count of the stage and the queue, to
  // keep the count out of the grant and the burst address. The compares come from registers,
  // and the push and the late pop only select one.
  assign burst_room = burst_room_q;
  assign burst_count_held = burst_count + BurstCountBits'(burst_stage_valid_q);
  assign room_step = {burst_push, burst_pop};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_room_q <= 1'b1;
    end else if (discard_i) begin
      burst_room_q <= 1'b1;
    end else begin
      unique case (room_step)
        2'b10:   burst_room_q <= 32'(burst_count_held) < BurstFifoDepth - 1;
        2'b01:   burst_room_q <= 32'(burst_count_held) < BurstFifoDepth + 1;
        default: burst_room_q <= 32'(burst_count_held) < BurstFifoDepth;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_stage_valid_q <= 1'b0;
    end else if (discard_i) begin
      burst_stage_valid_q <= 1'b0;
    end else begin
      burst_stage_valid_q <= burst_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_push) begin
      burst_stage_q <= burst_new;
    end
  end

  // the staged burst takes its start address from its stream
  always_comb begin
    burst_staged.stream = burst_stage_q.stream;
    burst_staged.addr = '0;
    burst_staged.len = burst_stage_q.len;
    burst_staged.final_burst = burst_stage_q.final_burst;
    for (int s = 0; s < Streams; s++) begin
      if (burst_stage_q.stream == StreamBits'(s)) begin
        burst_staged.addr = burst_addr_q[s];
      end
    end
  end

  // bursts awaiting address
  hfps_fifo #(
      .T    (burst_t),
      .DEPTH(BurstFifoDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (discard_i),
      .in_valid_i (burst_stage_valid_q),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_staged),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  // address stage
  // The address register loads whenever a queued burst can move up, also under discard, to keep
  // the discard off its enable. Only the valid follows the discard.
  assign aw_take   = aw_valid_q && data_in_ready && wr_req_ready_i && !cpl_addr_phase_q;
  assign burst_pop = burst_valid && !discard_i && (!aw_valid_q || aw_take);
  assign aw_load   = burst_valid && (!aw_valid_q || (data_in_ready && wr_req_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (burst_pop) begin
      aw_valid_q <= 1'b1;
    end else if (aw_take) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q <= '0;
    end else if (aw_load) begin
      aw_q <= burst_head;
    end
  end

  // bursts awaiting data
  hfps_fifo #(
      .T    (burst_t),
      .DEPTH(DataFifoDepth)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_take),
      .in_ready_o (data_in_ready),
      .in_data_i  (aw_q),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // fifo ready suffices
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // beat reads
  assign read_issue = data_valid
                   && ((SkidCountBits'(read_q) + skid_count) < SkidCountBits'(SkidDepth));
  assign data_pop = read_issue && (beat_index_q == data_head.len);
  assign ram_re = read_issue;
  assign ram_raddr = {data_head.stream, data_head.addr[RingSlotBits-1:0] + beat_index_q};
  // a stream code past the last stream only shows while the data queue is empty
  assign read_strb = (data_head.final_burst && (beat_index_q == data_head.len))
                   ? ((data_head.stream < StreamBits'(Streams)) ? tail_strb_q[data_head.stream]
                                                                 : '1)
                   : '1;

  for (genvar s = 0; s < Streams; s++) begin : g_ring_read
    assign ring_read[s] = read_issue && (data_head.stream == StreamBits'(s));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      read_q <= 1'b0;
      read_strb_q <= '0;
      read_last_q <= 1'b0;
    end else begin
      read_q <= read_issue;
      if (read_issue) begin
        beat_index_q <= data_pop ? '0 : beat_index_q + 1'b1;
        read_strb_q  <= read_strb;
        read_last_q  <= data_pop;
      end
    end
  end

  always_comb begin
    skid_in = '0;
    skid_in.data = ram_rdata;
    skid_in.strb = read_strb_q;
    skid_in.last = read_last_q;
  end

  // write data skid
  // The head of the skid is a register of its own, which also holds the completion record, to
  // keep every select off the data port. The record is loaded in every cycle of its ready, when
  // the skid is empty, so that the record valid stays off the wide select.
  assign skid_valid = skid_head_valid_q;
  assign skid_load  = !skid_head_valid_q || skid_pop;
  assign back_pop   = skid_load && back_valid;
  assign back_push  = read_q && !(skid_load && !back_valid);
  assign skid_count = SkidCountBits'(skid_head_valid_q) + SkidCountBits'(back_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_valid_q <= 1'b0;
    end else if (skid_load) begin
      skid_head_valid_q <= back_valid || read_q;
    end
  end

  always_comb begin
    cpl_word = '0;
    cpl_word.data = DataW'(cpl_i);
    cpl_word.strb = '1;
    cpl_word.last = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (cpl_ready_q) begin
      skid_head_q <= cpl_word;
    end else if (skid_load && (back_valid || read_q)) begin
      skid_head_q <= back_valid ? back_head : skid_in;
    end
  end

  // entries behind the head, with one-hot pointers
  assign back_valid = (back_count_q != '0);
  assign back_count = back_count_q;

  always_comb begin
    back_head = '0;
    for (int e = 0; e < BackDepth; e++) begin
      if (back_read_q[e]) begin
        back_head = back_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_write_q <= BackDepth'(1);
      back_read_q  <= BackDepth'(1);
      back_count_q <= '0;
    end else begin
      if (back_push) begin
        back_write_q <= {back_write_q[BackDepth-2:0], back_write_q[BackDepth-1]};
      end
      if (back_pop) begin
        back_read_q <= {back_read_q[BackDepth-2:0], back_read_q[BackDepth-1]};
      end
      if (back_push && !back_pop) begin
        back_count_q <= back_count_q + 1'b1;
      end else if (back_pop && !back_push) begin
        back_count_q <= back_count_q - 1'b1;
      end
    end
  end

  // the slot at the write pointer is free whenever a beat arrives, so it is written even when the
  // beat goes straight to the head, to keep the data port ready off its enable
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < BackDepth; e++) begin
      if (read_q && back_write_q[e]) begin
        back_q[e] <= skid_in;
      end
    end
  end

  // the record never meets a queued beat, so the pop leaves out its phase
  assign skid_pop = skid_valid && wr_dat_ready_i;

  // write responses of data bursts
  assign data_rsp = wr_rsp_valid_i && (wr_rsp_i.id == DataId);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (aw_take && !data_rsp) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (data_rsp && !aw_take) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // completion record
  assign cpl_ready_o = cpl_ready_q;
  assign cpl_take = cpl_valid_i && cpl_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q <= CplIdle;
      cpl_addr_phase_q <= 1'b0;
      cpl_data_phase_q <= 1'b0;
    end else begin
      unique case (cpl_state_q)
        CplIdle: begin
          if (cpl_take) begin
            cpl_state_q <= CplAddr;
            cpl_addr_phase_q <= 1'b1;
          end
        end
        CplAddr: begin
          if (wr_req_ready_i) begin
            cpl_state_q <= CplData;
            cpl_addr_phase_q <= 1'b0;
            cpl_data_phase_q <= 1'b1;
          end
        end
        CplData: begin
          if (wr_dat_ready_i) begin
            cpl_state_q <= CplResp;
            cpl_data_phase_q <= 1'b0;
          end
        end
        CplResp: begin
          if (wr_rsp_valid_i && (wr_rsp_i.id == CplId)) begin
            cpl_state_q <= CplIdle;
          end
        end
        default: begin
          cpl_state_q <= CplIdle;
          cpl_addr_phase_q <= 1'b0;
          cpl_data_phase_q <= 1'b0;
        end
      endcase
    end
  end

  // the record address loads with the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_addr_q <= '0;
    end else if (cpl_ready_q) begin
      cpl_addr_q <= cpl_addr_i;
    end
  end

  assign cpl_done_o = (cpl_state_q == CplResp) && wr_rsp_valid_i && (wr_rsp_i.id == CplId);
  assign cpl_err_o  = cpl_done_o && wr_rsp_i.resp[1];
  assign cpl_resp_o = wr_rsp_i.resp;

  // port outputs
  always_comb begin
    wr_req_o = '0;
    if (cpl_addr_phase_q) begin
      wr_req_valid_o = 1'b1;
      wr_req_o.addr = cpl_addr_q;
      wr_req_o.len = '0;
      wr_req_o.id = CplId;
    end else begin
      wr_req_valid_o = aw_valid_q && data_in_ready;
      wr_req_o.addr = {aw_q.addr, BeatShift'(0)};
      wr_req_o.len = aw_q.len;
      wr_req_o.id = DataId;
    end
  end

  assign wr_dat_valid_o = cpl_data_phase_q || skid_valid;
  assign wr_dat_o = skid_head_q;

  // The unit stays busy until its readies have caught up with it, because the clock gate would
  // otherwise hold a completion ready low that the sequencer waits on.
  assign ready_settling = !discard_i && ((!job_open && idle && (!cmd_ready_q || !cpl_ready_q))
                                       || (smp_ready_q && !smp_open_q)
                                       || (row_ready_q && !row_open_q));
  assign busy_o = !idle || ready_settling;

`ifndef SYNTHESIS
  logic [$bits(row_i.tag)-1:0] row_tag_q;

  always_ff @(posedge clk_i) begin
    if (row_take) begin
      row_tag_q <= row_i.tag;
    end
  end

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_dat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid_o && !wr_dat_ready_i |=> wr_dat_valid_o && $stable(
      wr_dat_o
  ));
  a_burst_in_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o |-> (32'(wr_req_o.addr[11:BeatShift]) + 32'(wr_req_o.len)) < 32'(4096 / BeatBytes));
  a_no_cpl_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_state_q != CplIdle |-> !aw_valid_q && !skid_valid && !read_q);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rsp |-> outstanding_q != '0 || aw_take);
  a_cpl_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_addr_phase_q == (cpl_state_q == CplAddr) && cpl_data_phase_q == (cpl_state_q == CplData));
  a_cpl_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i && wr_rsp_i.id == CplId |-> cpl_state_q == CplResp);
  a_burst_room_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_room_q == ((32'(burst_count) + 32'(burst_stage_valid_q)) < BurstFifoDepth));
  a_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_stage_valid_q && !discard_i |-> burst_in_ready);
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q |-> skid_count < SkidCountBits'(SkidDepth));
  a_cmd_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_take |-> idle && !job_open);
  a_cpl_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_take |-> idle && !job_open && !discard_i);
  a_smp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_take |-> smp_open_q && !full_q[StreamIndex] && !full_q[StreamCoord]);
  a_row_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_take |-> row_open_q && !full_q[StreamGroup]);
  a_full_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q == $past(full_next));
  a_smp_needs_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) smp_valid_i && !discard_i |-> smp_open_q);
  a_row_needs_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && !discard_i |-> row_open_q);
  a_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_take |-> row_i.pos == row_pos_q && row_i.last == (row_pos_q == last_pos_q));
  a_row_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_take && row_pos_q != '0 |-> row_i.tag == row_tag_q);
  a_cmd_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_take |-> cmd_i.sample_addr[7:0] == '0 && cmd_i.coord_out_addr[7:0] == '0
                 && cmd_i.group_addr[7:0] == '0);
  a_cmd_or_cpl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_take && cpl_take));
  a_single_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  for (genvar s = 0; s < Streams; s++) begin : g_low_full
    a_low_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      low_full_q[s] == (addr_q[s][AddrLowBits-1:0] == '1));
    a_slot_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_end_q[s] == (addr_q[s][RingSlotBits-1:0] == '1));
  end
  a_grant_no_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_take && (grant != '0)));
  a_stream_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid |-> data_head.stream < StreamBits'(Streams));
  a_back_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    back_push |-> back_count_q != BackCountBits'(BackDepth) || back_pop);
  a_back_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q |-> back_count_q != BackCountBits'(BackDepth));
  a_load_no_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_load |-> grant == '0);
  a_ring_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_taken_q |-> grant == '0 && ring_read == '0);
  a_back_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      back_write_q
  ) && $onehot(
      back_read_q
  ));
  a_cpl_ready_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_ready_q |-> cpl_state_q == CplIdle && !skid_valid && !read_q && !back_valid);
  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_room_q == {ring_count_q[StreamGroup] != RingCountBits'(RingDepth),
                    ring_count_q[StreamCoord] != RingCountBits'(RingDepth),
                    ring_count_q[StreamIndex] != RingCountBits'(RingDepth)});
  a_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_count_q[StreamIndex] <= RingCountBits'(RingDepth)
    && ring_count_q[StreamCoord] <= RingCountBits'(RingDepth)
    && ring_count_q[StreamGroup] <= RingCountBits'(RingDepth));
`endif

endmodule
