package hfps_fv_pkg;

  import hfps_pkg::*;

  // memory port reduced to 16-bit beats, 12-bit addresses, 4-bit ids and four bursts each way
  localparam cfg_t CFG_MPORT = '{
      max_points: 1024,
      cube_bits: 8,
      cube_ptr_bits: 6,
      page_bits: 6,
      lanes: 16,
      k_max: 4,
      tag_bits: 1,
      addr_bits: 12,
      data_bits: 16,
      id_bits: 4,
      lid_bits: 1,
      rd_outstanding: 4,
      wr_outstanding: 4,
      cache_lines: 4,
      mshrs: 2,
      banks: 2
  };

  localparam int unsigned FvAddrBits = CFG_MPORT.addr_bits;
  localparam int unsigned FvDataBits = CFG_MPORT.data_bits;
  localparam int unsigned FvStrbBits = CFG_MPORT.data_bits / 8;
  localparam int unsigned FvIdBits = CFG_MPORT.id_bits;
  localparam int unsigned FvLidBits = CFG_MPORT.lid_bits;
  localparam int unsigned FvClientBits = CFG_MPORT.id_bits - CFG_MPORT.lid_bits;

  typedef struct packed {
    logic [FvAddrBits-1:0] addr;
    logic [LenBits-1:0]    len;
    logic [FvLidBits-1:0]  id;
  } fv_rd_req_t;

  typedef struct packed {
    logic [FvDataBits-1:0] data;
    logic [FvLidBits-1:0]  id;
    logic [1:0]            resp;
    logic                  last;
  } fv_rd_rsp_t;

  typedef struct packed {
    logic [FvAddrBits-1:0] addr;
    logic [LenBits-1:0]    len;
    logic [FvLidBits-1:0]  id;
  } fv_wr_req_t;

  typedef struct packed {
    logic [FvDataBits-1:0] data;
    logic [FvStrbBits-1:0] strb;
    logic                  last;
  } fv_wr_dat_t;

  typedef struct packed {
    logic [FvLidBits-1:0] id;
    logic [1:0]           resp;
  } fv_wr_rsp_t;

  // client codes of the memory port's read and write ports
  function automatic logic [FvClientBits-1:0] rd_client_of(int unsigned port);
    case (port)
      RdPortDesc:     return FvClientBits'(ClientDesc);
      RdPortIngest:   return FvClientBits'(ClientIngest);
      RdPortReadback: return FvClientBits'(ClientReadback);
      default:        return FvClientBits'(ClientCacheFill);
    endcase
  endfunction

  function automatic logic [FvClientBits-1:0] wr_client_of(int unsigned port);
    case (port)
      WrPortBuild: return FvClientBits'(ClientBuild);
      WrPortCache: return FvClientBits'(ClientCacheWb);
      default:     return FvClientBits'(ClientOut);
    endcase
  endfunction

  function automatic logic [RdPorts-1:0] rd_ports_of(logic [FvClientBits-1:0] client);
    logic [RdPorts-1:0] ports;
    for (int unsigned p = 0; p < RdPorts; p++) begin
      ports[p] = (client == rd_client_of(p));
    end
    return ports;
  endfunction

  function automatic logic [WrPorts-1:0] wr_ports_of(logic [FvClientBits-1:0] client);
    logic [WrPorts-1:0] ports;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      ports[p] = (client == wr_client_of(p));
    end
    return ports;
  endfunction

endpackage
