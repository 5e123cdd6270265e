  // register and ring state as the ports show it
  logic [11:0] cover_write_addr;
  logic [31:0] cover_write_data;
  logic [3:0] cover_write_strobe;
  bit cover_write_addr_seen = 0;
  bit cover_write_data_seen = 0;
  logic [11:0] cover_read_addr;

  logic [31:0] cover_dring_base_lo = '0;
  logic [31:0] cover_dring_base_hi = '0;
  logic [31:0] cover_dring_size = '0;
  logic [31:0] cover_dring_prod = '0;
  logic [31:0] cover_cring_base_lo = '0;
  logic [31:0] cover_cring_base_hi = '0;
  logic [31:0] cover_cring_size = '0;
  logic [31:0] cover_cring_cons = '0;
  int unsigned cover_dring_cons = 0;
  int unsigned cover_cring_prod = 0;
  bit cover_paused = 0;

  logic [511:0] cover_descs[$];
  longint unsigned cover_record_addr = 0;
  logic [ID_BITS-1:0] cover_record_id;
  bit cover_record_open = 0;

  bit cover_dring_full = 0;
  bit cover_cring_full = 0;
  bit cover_host_paused = 0;
  bit cover_host_resumed = 0;

  covergroup cg_record with function sample (int status_code, bit known, int job_mode,
                                            int job_split, int group_k, bit all_points,
                                            bit repeated);
    status: coverpoint status_code {
      bins completed = {STS_OK};
      bins completed_drops = {STS_OK_DROPS};
      bins desc_error = {STS_DESC};
      bins bus_error = {STS_BUS};
      bins cube_overflow = {STS_CUBE_OVF};
      bins page_overflow = {STS_PAGE_OVF};
      bins not_enough = {STS_NOT_ENOUGH};
      bins aborted = {STS_ABORTED};
    }
    mode: coverpoint job_mode iff (known) {
      bins fps = {MODE_FPS};
      bins ball = {MODE_BALL};
      bins knn = {MODE_KNN};
    }
    split: coverpoint job_split iff (known) {
      bins split_773 = {773};
      bins split_881 = {881};
      bins split_665 = {665};
    }
    group_size: coverpoint group_k iff (known && job_mode != MODE_FPS) {
      bins k1 = {1};
      bins k64 = {64};
    }
    m_equals_n: coverpoint all_points iff (known) {bins hit = {1};}
    m_above_distinct: coverpoint repeated iff (known) {bins hit = {1};}
  endgroup

  covergroup cg_bus_error with function sample (int client_code, int resp_code);
    client: coverpoint client_code {
      bins desc = {CL_DESC};
      bins ingest = {CL_INGEST};
      bins build = {CL_BUILD};
      bins fill = {CL_FILL};
      bins writeback = {CL_WRITEBACK};
      bins out = {CL_OUT};
      bins readback = {CL_READBACK};
    }
    resp: coverpoint resp_code {
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    client_resp: cross client, resp;
  endgroup

  cg_record record_cover = new;
  cg_bus_error bus_error_cover = new;

  function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] data,
                                                logic [3:0] strobe);
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) old[8*lane+:8] = data[8*lane+:8];
    return old;
  endfunction

  function automatic int unsigned ring_fill(int unsigned prod, int unsigned cons,
                                            int unsigned size);
    return (prod + size - cons) % size;
  endfunction

  function automatic bit in_ring(longint unsigned addr, longint unsigned base, int unsigned size,
                                 int unsigned slot_bytes);
    return size >= 2 && addr >= base && addr < base + slot_bytes * longint'(size);
  endfunction

  function automatic int client_of_id(logic [ID_BITS-1:0] id);
    return int'(id[ID_BITS-1-:3]);
  endfunction

  // M above the distinct count shows as a repeated sample coordinate
  function automatic bit repeated_coordinate(longint unsigned addr, int unsigned count);
    bit seen[longint unsigned];
    for (int unsigned j = 0; j < count; j++) begin
      longint unsigned record = dram_read64(addr + 8 * longint'(j));
      if (seen.exists(record)) return 1;
      seen[record] = 1;
    end
    return 0;
  endfunction

  function automatic void sample_record(longint unsigned addr, logic [511:0] desc);
    int status = int'(dram_read32(addr + 4) & 32'hff);
    bit known = (status == STS_OK || status == STS_OK_DROPS) && dram_read32(addr) == desc[8*32+:32];
    int mode = int'(desc[1:0]);
    int split = 100 * int'(desc[11:8]) + 10 * int'(desc[15:12]) + int'(desc[19:16]);
    int k = int'(desc[4*32+:7]);
    int unsigned n = desc[1*32+:18];
    int unsigned m = desc[2*32+:18];
    bit repeated = known && repeated_coordinate(longint'(desc[13*32+:32]) << 8, m);
    record_cover.sample(status, known, mode, split, k, known && m == n, repeated);
  endfunction

  always @(posedge clk) begin
    bit dring_full, cring_full, host_paused, host_resumed;
    longint unsigned dring_base, cring_base;
    int unsigned dring_slots, cring_slots;
    logic [511:0] desc;

    dring_full = 0;
    cring_full = 0;
    host_paused = 0;
    host_resumed = 0;
    dring_base = {cover_dring_base_hi[7:0], cover_dring_base_lo[31:6], 6'b0};
    cring_base = {cover_cring_base_hi[7:0], cover_cring_base_lo[31:5], 5'b0};
    dring_slots = cover_dring_size[16:0];
    cring_slots = cover_cring_size[16:0];

    if (!rst_n) begin
      cover_dring_base_lo = '0;
      cover_dring_base_hi = '0;
      cover_dring_size = '0;
      cover_dring_prod = '0;
      cover_cring_base_lo = '0;
      cover_cring_base_hi = '0;
      cover_cring_size = '0;
      cover_cring_cons = '0;
      cover_dring_cons = 0;
      cover_cring_prod = 0;
      cover_paused = 0;
      cover_record_open = 0;
      cover_descs.delete();
      cover_write_addr_seen = 0;
      cover_write_data_seen = 0;
    end else begin
      // register writes
      if (s_axil_awvalid && s_axil_awready) begin
        cover_write_addr = s_axil_awaddr;
        cover_write_addr_seen = 1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        cover_write_data = s_axil_wdata;
        cover_write_strobe = s_axil_wstrb;
        cover_write_data_seen = 1;
      end
      if (cover_write_addr_seen && cover_write_data_seen) begin
        cover_write_addr_seen = 0;
        cover_write_data_seen = 0;
        case ({cover_write_addr[11:2], 2'b00})
          REG_DRING_BASE_LO:
          cover_dring_base_lo = merge_strobes(cover_dring_base_lo, cover_write_data, cover_write_strobe);
          REG_DRING_BASE_HI:
          cover_dring_base_hi = merge_strobes(cover_dring_base_hi, cover_write_data, cover_write_strobe);
          REG_DRING_SIZE:
          cover_dring_size = merge_strobes(cover_dring_size, cover_write_data, cover_write_strobe);
          REG_CRING_BASE_LO:
          cover_cring_base_lo = merge_strobes(cover_cring_base_lo, cover_write_data, cover_write_strobe);
          REG_CRING_BASE_HI:
          cover_cring_base_hi = merge_strobes(cover_cring_base_hi, cover_write_data, cover_write_strobe);
          REG_CRING_SIZE:
          cover_cring_size = merge_strobes(cover_cring_size, cover_write_data, cover_write_strobe);
          REG_CRING_CONS:
          cover_cring_cons = merge_strobes(cover_cring_cons, cover_write_data, cover_write_strobe);
          REG_DRING_PROD: begin
            cover_dring_prod = merge_strobes(cover_dring_prod, cover_write_data, cover_write_strobe);
            dring_slots = cover_dring_size[16:0];
            dring_full = dring_slots >= 2 &&
                ring_fill(cover_dring_prod[15:0], cover_dring_cons, dring_slots) == dring_slots - 1;
          end
          REG_RESUME: begin
            host_resumed = cover_paused && cover_write_strobe[0] && cover_write_data[0];
            if (host_resumed) cover_paused = 0;
          end
          default: ;
        endcase
      end

      // register reads
      if (s_axil_arvalid && s_axil_arready) cover_read_addr = {s_axil_araddr[11:2], 2'b00};
      if (s_axil_rvalid && s_axil_rready) begin
        host_paused = (cover_read_addr == REG_STATUS && s_axil_rdata[ST_PAUSED]) ||
            (cover_read_addr == REG_IRQ_STATUS && s_axil_rdata[IRQ_PAUSED]);
        if (host_paused) cover_paused = 1;
      end

      // descriptor fetches
      if (m_axi_arvalid && m_axi_arready && client_of_id(m_axi_arid) == CL_DESC &&
          in_ring(longint'(m_axi_araddr), dring_base, dring_slots, 64)) begin
        for (int word = 0; word < 16; word++)
          desc[32*word+:32] = dram_read32(longint'(m_axi_araddr) + 4 * word);
        cover_descs.push_back(desc);
        cover_dring_cons = int'((longint'(m_axi_araddr) - dring_base) / 64 + 1) % dring_slots;
      end

      // completion records
      if (m_axi_awvalid && m_axi_awready && client_of_id(m_axi_awid) == CL_OUT &&
          in_ring(longint'(m_axi_awaddr), cring_base, cring_slots, 32)) begin
        cover_record_addr = longint'(m_axi_awaddr);
        cover_record_id = m_axi_awid;
        cover_record_open = 1;
      end
      // every fetch ends in exactly one record, in fetch order
      if (m_axi_bvalid && m_axi_bready && cover_record_open && m_axi_bid == cover_record_id) begin
        cover_record_open = 0;
        desc = cover_descs.size() > 0 ? cover_descs.pop_front() : '0;
        if (m_axi_bresp == RESP_OKAY) begin
          cover_cring_prod = int'((cover_record_addr - cring_base) / 32 + 1) % cring_slots;
          cring_full = ring_fill(cover_cring_prod, cover_cring_cons[15:0], cring_slots) ==
              cring_slots - 1;
          sample_record(cover_record_addr, desc);
        end
      end

      // error responses
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1])
        bus_error_cover.sample(client_of_id(m_axi_rid), int'(m_axi_rresp));
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1])
        bus_error_cover.sample(client_of_id(m_axi_bid), int'(m_axi_bresp));
    end

    cover_dring_full <= dring_full;
    cover_cring_full <= cring_full;
    cover_host_paused <= host_paused;
    cover_host_resumed <= host_resumed;
  end

  cp_dring_full: cover property (@(posedge clk) cover_dring_full);
  cp_cring_full: cover property (@(posedge clk) cover_cring_full);
  cp_host_paused: cover property (@(posedge clk) cover_host_paused);
  cp_host_resumed: cover property (@(posedge clk) cover_host_resumed);

`include "tb_tests_cover.svh"
