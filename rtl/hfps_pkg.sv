package hfps_pkg;

  // configuration record
  typedef struct packed {
    int unsigned max_points;
    int unsigned cube_bits;
    int unsigned cube_ptr_bits;
    int unsigned page_bits;
    int unsigned lanes;
    int unsigned k_max;
    int unsigned tag_bits;
    int unsigned addr_bits;
    int unsigned data_bits;
    int unsigned id_bits;
    int unsigned lid_bits;
    int unsigned rd_outstanding;
    int unsigned wr_outstanding;
    int unsigned cache_lines;
    int unsigned mshrs;
    int unsigned banks;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      max_points: 131072,
      cube_bits: 17,
      cube_ptr_bits: 13,
      page_bits: 14,
      lanes: 16,
      k_max: 64,
      tag_bits: 2,
      addr_bits: 40,
      data_bits: 256,
      id_bits: 8,
      lid_bits: 5,
      rd_outstanding: 32,
      wr_outstanding: 64,
      cache_lines: 64,
      mshrs: 16,
      banks: 2
  };

  // 16K point tables
  localparam cfg_t CFG_16K = '{
      max_points: 16384,
      cube_bits: 14,
      cube_ptr_bits: 10,
      page_bits: 11,
      lanes: 16,
      k_max: 64,
      tag_bits: 2,
      addr_bits: 40,
      data_bits: 256,
      id_bits: 8,
      lid_bits: 5,
      rd_outstanding: 32,
      wr_outstanding: 64,
      cache_lines: 64,
      mshrs: 16,
      banks: 2
  };

`ifdef HFPS_CFG_16K
  localparam cfg_t CFG = CFG_16K;
`else
  localparam cfg_t CFG = CFG_DEFAULT;
`endif

  // memory format widths
  localparam int unsigned XBits = 15;
  localparam int unsigned YBits = 15;
  localparam int unsigned ZBits = 11;
  localparam int unsigned CoordBits = XBits + YBits + ZBits;
  localparam int unsigned IdxBits = 17;
  localparam int unsigned CountBits = 18;
  localparam int unsigned DistBits = 32;
  localparam int unsigned KeyBits = DistBits + IdxBits;
  localparam int unsigned SlotBits = 64;
  localparam int unsigned AxisSplitBits = 4;
  localparam int unsigned BoxBits = 8;

  // widths from the configuration
  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned LaneBits = $clog2(CFG.lanes);
  localparam int unsigned CubeBits = CFG.cube_bits;
  localparam int unsigned CubePtrBits = CFG.cube_ptr_bits;
  localparam int unsigned PageBits = CFG.page_bits;
  localparam int unsigned MaxCubes = 1 << CFG.cube_ptr_bits;
  localparam int unsigned MaxPages = 1 << CFG.page_bits;
  localparam int unsigned BlockBits = 6;
  localparam int unsigned BlockCubes = 1 << BlockBits;
  localparam int unsigned OccWords = (1 << CFG.cube_bits) >> BlockBits;
  localparam int unsigned OccWordBits = CFG.cube_bits - BlockBits;
  localparam int unsigned TagBits = CFG.tag_bits;
  localparam int unsigned Queries = 1 << CFG.tag_bits;
  localparam int unsigned KBits = $clog2(CFG.k_max + 1);
  localparam int unsigned AddrBits = CFG.addr_bits;
  localparam int unsigned DataBits = CFG.data_bits;
  localparam int unsigned StrbBits = CFG.data_bits / 8;
  localparam int unsigned IdBits = CFG.id_bits;
  localparam int unsigned LidBits = CFG.lid_bits;
  localparam int unsigned ClientBits = CFG.id_bits - CFG.lid_bits;
  localparam int unsigned LineBits = $clog2(CFG.cache_lines);
  localparam int unsigned MshrBits = $clog2(CFG.mshrs);
  localparam int unsigned LenBits = 4;
  localparam int unsigned Banks = CFG.banks;
  localparam int unsigned BankBits = $clog2(CFG.banks);

  // fp32 coordinate fields
  typedef struct packed {
    logic        sign;
    logic [7:0]  exponent;
    logic [22:0] fraction;
  } fp32_t;

  // memory record sizes
  localparam int unsigned PageCoordBytes = 128;
  localparam int unsigned PageDistBytes = 64;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned CplBytes = 32;

  // largest exact squared distance, (2^15-1)^2 * 2 + (2^11-1)^2
  localparam logic [DistBits-1:0] MaxSqDist = 32'd2151542787;
  localparam logic [DistBits-1:0] DistInit = '1;

  typedef enum logic [1:0] {
    ModeFps  = 2'd0,
    ModeBall = 2'd1,
    ModeKnn  = 2'd2
  } mode_e;

  typedef enum logic {
    FmtFp32  = 1'b0,
    FmtInt16 = 1'b1
  } fmt_e;

  typedef enum logic [7:0] {
    StatusOk           = 8'd0,
    StatusOkDrops      = 8'd1,
    StatusDescError    = 8'd2,
    StatusBusError     = 8'd3,
    StatusCubeOverflow = 8'd4,
    StatusPageOverflow = 8'd5,
    StatusFewPoints    = 8'd6,
    StatusAborted      = 8'd7
  } status_e;

  // bus clients
  typedef enum logic [2:0] {
    ClientDesc      = 3'd0,
    ClientIngest    = 3'd1,
    ClientBuild     = 3'd2,
    ClientCacheFill = 3'd3,
    ClientCacheWb   = 3'd4,
    ClientOut       = 3'd5,
    ClientReadback  = 3'd6
  } client_e;

  // memory port clients
  localparam int unsigned RdPorts = 4;
  localparam int unsigned RdPortDesc = 0;
  localparam int unsigned RdPortIngest = 1;
  localparam int unsigned RdPortCache = 2;
  localparam int unsigned RdPortReadback = 3;
  localparam int unsigned WrPorts = 3;
  localparam int unsigned WrPortBuild = 0;
  localparam int unsigned WrPortCache = 1;
  localparam int unsigned WrPortOut = 2;

  typedef enum logic [2:0] {
    PhaseIdle   = 3'd0,
    PhaseClear  = 3'd1,
    PhaseBuild  = 3'd2,
    PhaseSample = 3'd3,
    PhaseGroup  = 3'd4,
    PhaseFinish = 3'd5,
    PhaseDrain  = 3'd6,
    PhaseWait   = 3'd7
  } phase_e;

  // points and keys
  typedef struct packed {
    logic [ZBits-1:0] z;
    logic [YBits-1:0] y;
    logic [XBits-1:0] x;
  } coord_t;

  // same bit order as a page slot word below bit 58
  typedef struct packed {
    logic [IdxBits-1:0] index;
    coord_t             pos;
  } point_t;

  typedef logic [DistBits-1:0] dist_t;

  typedef struct packed {
    dist_t              dval;
    logic [IdxBits-1:0] nindex;
  } key_t;

  typedef struct packed {
    logic [BoxBits-1:0] zmax;
    logic [BoxBits-1:0] zmin;
    logic [BoxBits-1:0] ymax;
    logic [BoxBits-1:0] ymin;
    logic [BoxBits-1:0] xmax;
    logic [BoxBits-1:0] xmin;
  } box_t;

  typedef struct packed {
    logic [AxisSplitBits-1:0] sz;
    logic [AxisSplitBits-1:0] sy;
    logic [AxisSplitBits-1:0] sx;
  } split_t;

  typedef logic [PageBits-1:0] page_t;
  typedef logic [CubePtrBits-1:0] cube_ptr_t;
  typedef logic [CubeBits-1:0] cube_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [Lanes-1:0] mask_t;
  typedef logic [BankBits-1:0] bank_t;

  typedef struct packed {
    page_t             head;
    page_t             tail;
    logic [LaneBits:0] fill;
    box_t              box;
  } ptab_entry_t;

  // descriptor in memory
  typedef struct packed {
    logic [31:0] reserved15;
    logic [31:0] group_base;
    logic [31:0] coord_out_base;
    logic [31:0] sample_base;
    logic [31:0] page_dist_base;
    logic [31:0] page_coord_base;
    logic [31:0] input_base;
    logic [31:0] tag;
    logic [15:0] reserved7;
    logic [15:0] oz;
    logic [15:0] oy;
    logic [15:0] ox;
    logic [31:0] radius_sq;
    logic [24:0] reserved4;
    logic [6:0]  k;
    logic [14:0] reserved3;
    logic [16:0] start;
    logic [13:0] reserved2;
    logic [17:0] m;
    logic [13:0] reserved1;
    logic [17:0] n;
    logic [7:0]  scale;
    logic [3:0]  reserved0b;
    logic [3:0]  sz;
    logic [3:0]  sy;
    logic [3:0]  sx;
    logic [4:0]  reserved0a;
    logic        format;
    logic [1:0]  mode;
  } desc_mem_t;

  // decoded job
  typedef struct packed {
    logic                 serial;
    logic [7:0]           status;
    mode_e                mode;
    fmt_e                 format;
    split_t               split;
    logic signed [7:0]    scale;
    logic [CountBits-1:0] n;
    logic [CountBits-1:0] m;
    logic [IdxBits-1:0]   start;
    logic [KBits-1:0]     k;
    dist_t                radius_sq;
    logic signed [15:0]   ox;
    logic signed [15:0]   oy;
    logic signed [15:0]   oz;
    logic [31:0]          tag;
    logic [AddrBits-1:0]  input_addr;
    logic [AddrBits-1:0]  page_coord_addr;
    logic [AddrBits-1:0]  page_dist_addr;
    logic [AddrBits-1:0]  sample_addr;
    logic [AddrBits-1:0]  coord_out_addr;
    logic [AddrBits-1:0]  group_addr;
  } job_t;

  // completion record in memory
  typedef struct packed {
    logic [31:0] err_addr;
    logic [31:0] cycles;
    logic [31:0] samples;
    logic [31:0] nan_drops;
    logic [31:0] crop_drops;
    logic [31:0] admitted;
    logic [20:0] reserved1;
    logic [2:0]  client;
    logic [7:0]  status;
    logic [31:0] tag;
  } cpl_t;


  // unit commands
  typedef struct packed {
    logic [AddrBits-1:0]  addr;
    logic [CountBits-1:0] count;
    fmt_e                 format;
    logic signed [7:0]    scale;
    logic signed [15:0]   ox;
    logic signed [15:0]   oy;
    logic signed [15:0]   oz;
    logic                 readback;
  } ingest_cmd_t;

  typedef struct packed {
    split_t              split;
    logic [IdxBits-1:0]  start;
    logic [AddrBits-1:0] page_coord_addr;
    logic [AddrBits-1:0] page_dist_addr;
  } build_cmd_t;

  typedef struct packed {
    mode_e                mode;
    logic [CountBits-1:0] m;
    logic [KBits-1:0]     k;
    logic signed [15:0]   ox;
    logic signed [15:0]   oy;
    logic signed [15:0]   oz;
    logic [AddrBits-1:0]  sample_addr;
    logic [AddrBits-1:0]  coord_out_addr;
    logic [AddrBits-1:0]  group_addr;
  } out_cmd_t;

  typedef struct packed {
    mode_e               mode;
    logic [AddrBits-1:0] page_coord_addr;
    logic [AddrBits-1:0] page_dist_addr;
  } cache_cmd_t;

  // sampling and grouping streams
  typedef struct packed {
    tag_t             tag;
    mode_e            mode;
    point_t           center;
    dist_t            bound;
    logic [KBits-1:0] k;
  } query_t;

  typedef struct packed {
    tag_t  tag;
    page_t page;
    mask_t mask;
  } page_req_t;

  typedef struct packed {
    tag_t                tag;
    logic [LineBits-1:0] line;
    page_t               page;
    mask_t               mask;
    point_t [Lanes-1:0]  slot;
    dist_t [Lanes-1:0]   dval;
  } page_dlv_t;

  typedef struct packed {
    logic [LineBits-1:0] line;
    logic                write;
    dist_t [Lanes-1:0]   dval;
  } page_ret_t;

  typedef struct packed {
    page_t  page;
    key_t   key;
    coord_t pos;
  } blkmax_t;

  typedef struct packed {
    key_t   key;
    coord_t pos;
    page_t  page;
  } sample_t;

  typedef struct packed {
    tag_t              tag;
    logic [PageBits:0] pages;
  } qdone_t;

  typedef struct packed {
    tag_t tag;
    key_t key;
  } cand_t;

  typedef struct packed {
    logic [Queries-1:0] valid;
    key_t [Queries-1:0] key;
  } thresh_t;

  typedef struct packed {
    tag_t               tag;
    logic [KBits-1:0]   pos;
    logic [IdxBits-1:0] index;
    logic               last;
  } row_entry_t;

  typedef struct packed {
    logic [IdxBits-1:0] index;
    coord_t             pos;
  } out_sample_t;

  // memory port client side
  typedef struct packed {
    logic [AddrBits-1:0] addr;
    logic [LenBits-1:0]  len;
    logic [LidBits-1:0]  id;
  } rd_req_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [LidBits-1:0]  id;
    logic [1:0]          resp;
    logic                last;
  } rd_rsp_t;

  typedef struct packed {
    logic [AddrBits-1:0] addr;
    logic [LenBits-1:0]  len;
    logic [LidBits-1:0]  id;
  } wr_req_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    logic                last;
  } wr_dat_t;

  typedef struct packed {
    logic [LidBits-1:0] id;
    logic [1:0]         resp;
  } wr_rsp_t;

  typedef struct packed {
    logic                valid;
    client_e             client;
    logic [1:0]          resp;
    logic [AddrBits-1:0] addr;
  } bus_err_t;

  // job context, from the build slot to the sample slot
  typedef struct packed {
    job_t                 job;
    bank_t                bank;
    status_e              status;
    logic [CountBits-1:0] admitted;
    logic [CountBits-1:0] crop;
    logic [CountBits-1:0] nan;
    point_t               start;
    bus_err_t             bus_err;
  } job_ctx_t;

  // sequencer state seen by the register block
  typedef struct packed {
    logic                active;
    logic                paused;
    phase_e              phase;
    logic                bld_busy;
    logic                bld_serial;
    phase_e              bld_phase;
    logic                smp_busy;
    logic [31:0]         tag;
    logic [31:0]         bld_tag;
    logic [AddrBits-1:0] dbg_dist_addr;
  } seq_status_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // debug window
  typedef enum logic [3:0] {
    DbgOccBitmap  = 4'd0,
    DbgOccPointer = 4'd1,
    DbgPageTable  = 4'd2,
    DbgNextPage   = 4'd3,
    DbgPageBox    = 4'd4,
    DbgLevel0     = 4'd5,
    DbgLevel1     = 4'd6,
    DbgLevel2     = 4'd7,
    DbgLevel3     = 4'd8,
    DbgTop        = 4'd9,
    DbgLeaf       = 4'd10,
    DbgPageDist   = 4'd11
  } dbg_table_e;

  localparam int unsigned DbgDataBits = 96;

  typedef struct packed {
    dbg_table_e  table_sel;
    logic [19:0] addr;
  } dbg_req_t;

  typedef logic [DbgDataBits-1:0] dbg_data_t;

  // performance counters
  localparam int unsigned PerfCounters = 16;
  localparam int unsigned PerfCyclesBuild = 0;
  localparam int unsigned PerfCyclesSample = 1;
  localparam int unsigned PerfCyclesGroup = 2;
  localparam int unsigned PerfCyclesFinish = 3;
  localparam int unsigned PerfReadBuild = 4;
  localparam int unsigned PerfReadSample = 5;
  localparam int unsigned PerfReadGroup = 6;
  localparam int unsigned PerfWriteBuild = 7;
  localparam int unsigned PerfWriteSample = 8;
  localparam int unsigned PerfWriteGroup = 9;
  localparam int unsigned PerfDistEvals = 10;
  localparam int unsigned PerfCacheHits = 11;
  localparam int unsigned PerfCacheMisses = 12;
  localparam int unsigned PerfIterations = 13;
  localparam int unsigned PerfCyclesJob = 14;
  localparam int unsigned PerfWriteFinish = 15;

  typedef logic [PerfCounters-1:0][31:0] perf_t;

  // gated units
  localparam int unsigned UnitMport = 0;
  localparam int unsigned UnitIngest = 1;
  localparam int unsigned UnitBuild = 2;
  localparam int unsigned UnitCube = 3;
  localparam int unsigned UnitCache = 4;
  localparam int unsigned UnitDist = 5;
  localparam int unsigned UnitMax = 6;
  localparam int unsigned UnitTopk = 7;
  localparam int unsigned UnitSeq = 8;
  localparam int unsigned UnitOut = 9;
  localparam int unsigned Units = 10;

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegDringBaseLo = 12'h010;
  localparam logic [11:0] RegDringBaseHi = 12'h014;
  localparam logic [11:0] RegDringSize = 12'h018;
  localparam logic [11:0] RegDringProd = 12'h01C;
  localparam logic [11:0] RegDringCons = 12'h020;
  localparam logic [11:0] RegCringBaseLo = 12'h030;
  localparam logic [11:0] RegCringBaseHi = 12'h034;
  localparam logic [11:0] RegCringSize = 12'h038;
  localparam logic [11:0] RegCringProd = 12'h03C;
  localparam logic [11:0] RegCringCons = 12'h040;
  localparam logic [11:0] RegIrqStatus = 12'h050;
  localparam logic [11:0] RegIrqEnable = 12'h054;
  localparam logic [11:0] RegStatus = 12'h058;
  localparam logic [11:0] RegAbort = 12'h060;
  localparam logic [11:0] RegCheckpoint = 12'h064;
  localparam logic [11:0] RegResume = 12'h068;
  localparam logic [11:0] RegCplErrTag = 12'h070;
  localparam logic [11:0] RegCplErrStatus = 12'h074;
  localparam logic [11:0] RegBusErrInfo = 12'h080;
  localparam logic [11:0] RegBusErrAddrLo = 12'h084;
  localparam logic [11:0] RegBusErrAddrHi = 12'h088;
  localparam logic [11:0] RegJobTag = 12'h090;
  localparam logic [11:0] RegIteration = 12'h094;
  localparam logic [11:0] RegBuildTag = 12'h098;
  localparam logic [11:0] RegDbgCtrl = 12'h0A0;
  localparam logic [11:0] RegDbgAddr = 12'h0A4;
  localparam logic [11:0] RegDbgStatus = 12'h0A8;
  localparam logic [11:0] RegDbgData0 = 12'h0B0;
  localparam logic [11:0] RegDbgData1 = 12'h0B4;
  localparam logic [11:0] RegDbgData2 = 12'h0B8;
  localparam logic [11:0] RegPerfBase = 12'h100;

  localparam logic [31:0] IdValue = 32'h4846_5053;
  localparam logic [31:0] VersionValue = 32'h0001_0101;

endpackage
