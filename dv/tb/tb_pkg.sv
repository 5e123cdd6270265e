/* verilator coverage_off */
package tb_pkg;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_DRING_BASE_LO = 12'h010;
  localparam logic [11:0] REG_DRING_BASE_HI = 12'h014;
  localparam logic [11:0] REG_DRING_SIZE = 12'h018;
  localparam logic [11:0] REG_DRING_PROD = 12'h01C;
  localparam logic [11:0] REG_DRING_CONS = 12'h020;
  localparam logic [11:0] REG_CRING_BASE_LO = 12'h030;
  localparam logic [11:0] REG_CRING_BASE_HI = 12'h034;
  localparam logic [11:0] REG_CRING_SIZE = 12'h038;
  localparam logic [11:0] REG_CRING_PROD = 12'h03C;
  localparam logic [11:0] REG_CRING_CONS = 12'h040;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h050;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h054;
  localparam logic [11:0] REG_STATUS = 12'h058;
  localparam logic [11:0] REG_ABORT = 12'h060;
  localparam logic [11:0] REG_CHECKPOINT = 12'h064;
  localparam logic [11:0] REG_RESUME = 12'h068;
  localparam logic [11:0] REG_CPL_ERR_TAG = 12'h070;
  localparam logic [11:0] REG_CPL_ERR_STATUS = 12'h074;
  localparam logic [11:0] REG_BUSERR_INFO = 12'h080;
  localparam logic [11:0] REG_BUSERR_ADDR_LO = 12'h084;
  localparam logic [11:0] REG_BUSERR_ADDR_HI = 12'h088;
  localparam logic [11:0] REG_JOB_TAG = 12'h090;
  localparam logic [11:0] REG_ITERATION = 12'h094;
  localparam logic [11:0] REG_BUILD_TAG = 12'h098;
  localparam logic [11:0] REG_DBG_CTRL = 12'h0A0;
  localparam logic [11:0] REG_DBG_ADDR = 12'h0A4;
  localparam logic [11:0] REG_DBG_STATUS = 12'h0A8;
  localparam logic [11:0] REG_DBG_DATA0 = 12'h0B0;
  localparam logic [11:0] REG_DBG_DATA1 = 12'h0B4;
  localparam logic [11:0] REG_DBG_DATA2 = 12'h0B8;
  localparam logic [11:0] REG_PERF = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h4846_5053;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0101;

  // IRQ_STATUS and STATUS bits
  localparam int IRQ_CPL = 0;
  localparam int IRQ_CPL_ERR = 1;
  localparam int IRQ_PAUSED = 2;
  localparam int IRQ_DESC_ERR = 3;
  localparam int ST_ACTIVE = 0;
  localparam int ST_PAUSED = 1;
  localparam int ST_HALTED = 2;
  localparam int ST_QUIESCENT = 3;
  localparam int ST_DEBUG_BUSY = 8;
  localparam int ST_BUILD_BUSY = 9;
  localparam int ST_SAMPLE_BUSY = 10;
  localparam int ST_REGION_WAIT = 11;

  // STATUS phase fields, oldest running job in bits 6:4 and build slot in bits 14:12
  localparam int ST_PHASE_LSB = 4;
  localparam int ST_BUILD_PHASE_LSB = 12;
  localparam int PHASE_WAIT = 7;

  // debug tables
  localparam int DBG_BITMAP = 0;
  localparam int DBG_OCC_PTR = 1;
  localparam int DBG_PAGE_TABLE = 2;
  localparam int DBG_NEXT_PAGE = 3;
  localparam int DBG_PAGE_BOX = 4;
  localparam int DBG_LEVEL0 = 5;
  localparam int DBG_LEVEL1 = 6;
  localparam int DBG_LEVEL2 = 7;
  localparam int DBG_LEVEL3 = 8;
  localparam int DBG_TOP = 9;
  localparam int DBG_LEAF = 10;
  localparam int DBG_DIST = 11;

  // performance counters
  localparam int PERF_CYC_BUILD = 0;
  localparam int PERF_CYC_SAMPLE = 1;
  localparam int PERF_CYC_GROUP = 2;
  localparam int PERF_CYC_DONE = 3;
  localparam int PERF_RD_BUILD = 4;
  localparam int PERF_RD_SAMPLE = 5;
  localparam int PERF_RD_GROUP = 6;
  localparam int PERF_WR_BUILD = 7;
  localparam int PERF_WR_SAMPLE = 8;
  localparam int PERF_WR_GROUP = 9;
  localparam int PERF_EVALS = 10;
  localparam int PERF_HITS = 11;
  localparam int PERF_MISSES = 12;
  localparam int PERF_ITERATIONS = 13;
  localparam int PERF_CYC_JOB = 14;
  localparam int PERF_WR_DONE = 15;

  // completion status codes
  localparam int STS_OK = 0;
  localparam int STS_OK_DROPS = 1;
  localparam int STS_DESC = 2;
  localparam int STS_BUS = 3;
  localparam int STS_CUBE_OVF = 4;
  localparam int STS_PAGE_OVF = 5;
  localparam int STS_NOT_ENOUGH = 6;
  localparam int STS_ABORTED = 7;

  // AXI client codes, upper three ID bits
  localparam int CL_DESC = 0;
  localparam int CL_INGEST = 1;
  localparam int CL_BUILD = 2;
  localparam int CL_FILL = 3;
  localparam int CL_WRITEBACK = 4;
  localparam int CL_OUT = 5;
  localparam int CL_READBACK = 6;

  localparam int MODE_FPS = 0;
  localparam int MODE_BALL = 1;
  localparam int MODE_KNN = 2;

  localparam int FMT_FP32 = 0;
  localparam int FMT_INT16 = 1;

  localparam int SCENE_STREET = 0;
  localparam int SCENE_ONE_CUBE = 1;
  localparam int SCENE_DUPLICATES = 2;
  localparam int SCENE_LIMITS = 3;
  localparam int SCENE_RADIUS_EDGE = 4;
  localparam int SCENE_UNIFORM = 5;
  localparam int SCENE_DROPS = 6;

  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  typedef struct {
    int mode;
    int format;
    int sx;
    int sy;
    int sz;
    int scale;
    int n;
    int m;
    int start;
    int k;
    int unsigned radius2;
    int ox;
    int oy;
    int oz;
    int unsigned tag;
    longint unsigned input_addr;
    longint unsigned page_coord_addr;
    longint unsigned page_dist_addr;
    longint unsigned sample_addr;
    longint unsigned coord_addr;
    longint unsigned group_addr;
  } job_t;

  typedef struct {
    int unsigned tag;
    int status;
    int client;
    int unsigned admitted;
    int unsigned crop;
    int unsigned nan;
    int unsigned samples;
    int unsigned cycles;
    int unsigned err_addr;
  } cpl_t;

  // memory
  import "DPI-C" function void dram_clear();
  import "DPI-C" function void dram_read_beat(longint unsigned addr, output bit [255:0] data);
  import "DPI-C" function void dram_write_beat(longint unsigned addr, input bit [255:0] data,
                                               input bit [31:0] strobe);
  import "DPI-C" function int unsigned dram_read32(longint unsigned addr);
  import "DPI-C" function void dram_write32(longint unsigned addr, int unsigned value);
  import "DPI-C" function longint unsigned dram_read64(longint unsigned addr);
  import "DPI-C" function void dram_fill(longint unsigned addr, longint unsigned size,
                                         int unsigned value);

  // scenes
  import "DPI-C" function int tb_scene_make(int kind, int n, longint unsigned seed, int format);
  import "DPI-C" function void tb_scene_load(longint unsigned addr);
  import "DPI-C" function int tb_scene_scale();
  import "DPI-C" function int tb_scene_origin(int axis);
  import "DPI-C" function int unsigned tb_scene_start_hint();
  import "DPI-C" function int unsigned tb_scene_radius2_hint();
  import "DPI-C" function int unsigned tb_scene_record_bytes();
  import "DPI-C" function longint unsigned tb_rand64(longint unsigned seed, longint unsigned step);

  // reference model
  import "DPI-C" function int tb_ref_ingest_dram(longint unsigned addr, int unsigned n, int format,
                                                 int scale, int ox, int oy, int oz);
  import "DPI-C" function int tb_ref_desc_valid(longint unsigned addr);
  import "DPI-C" function int tb_ref_expected_status(longint unsigned addr);
  import "DPI-C" function int tb_ref_layout(int sx, int sy, int sz, output int unsigned cubes,
                                            output int unsigned pages);
  import "DPI-C" function int unsigned tb_ref_cube_code(int unsigned index, int sx, int sy,
                                                        int sz);
  import "DPI-C" function int unsigned ref_count();
  import "DPI-C" function int unsigned ref_admitted_count();
  import "DPI-C" function int unsigned ref_crop_drops();
  import "DPI-C" function int unsigned ref_nan_drops();
  import "DPI-C" function int ref_admitted(int unsigned index);
  import "DPI-C" function int unsigned ref_coord(int unsigned index, int axis);
  import "DPI-C" function int unsigned ref_distinct_count();
  import "DPI-C" function longint unsigned ref_dist2(int unsigned a, int unsigned b);
  import "DPI-C" function int ref_fps(int unsigned start, int unsigned m);
  import "DPI-C" function int unsigned ref_sample(int unsigned j);
  import "DPI-C" function longint unsigned ref_sample_dist2(int unsigned j);
  import "DPI-C" function int ref_ball(int unsigned radius2, int unsigned k);
  import "DPI-C" function int ref_knn(int unsigned k);
  import "DPI-C" function int unsigned ref_group(int unsigned j, int unsigned slot);
  import "DPI-C" function void ref_biased_prepare(int unsigned centers);
  import "DPI-C" function int unsigned ref_biased(int unsigned index);

  import "DPI-C" function int tb_vcd_enables_found();
  import "DPI-C" function int tb_vcd_enables_high();
  import "DPI-C" function int tb_vcd_toggles(string file, longint unsigned from,
                                             longint unsigned to, string exclude, string clock_name,
                                             int report);

  function automatic logic [31:0] desc_word(job_t job, int word);
    case (word)
      0:
      desc_word = {job.scale[7:0], 4'd0, job.sz[3:0], job.sy[3:0], job.sx[3:0], 5'd0,
                   job.format[0], job.mode[1:0]};
      1: desc_word = job.n;
      2: desc_word = job.m;
      3: desc_word = job.start;
      4: desc_word = job.k;
      5: desc_word = job.radius2;
      6: desc_word = {job.oy[15:0], job.ox[15:0]};
      7: desc_word = {16'd0, job.oz[15:0]};
      8: desc_word = job.tag;
      9: desc_word = job.input_addr[39:8];
      10: desc_word = job.page_coord_addr[39:8];
      11: desc_word = job.page_dist_addr[39:8];
      12: desc_word = job.sample_addr[39:8];
      13: desc_word = job.coord_addr[39:8];
      14: desc_word = job.group_addr[39:8];
      default: desc_word = '0;
    endcase
  endfunction

  function automatic string status_name(int status);
    case (status)
      STS_OK: return "completed";
      STS_OK_DROPS: return "completed with drops";
      STS_DESC: return "descriptor error";
      STS_BUS: return "bus error";
      STS_CUBE_OVF: return "cube overflow";
      STS_PAGE_OVF: return "page overflow";
      STS_NOT_ENOUGH: return "not enough points";
      STS_ABORTED: return "aborted";
      default: return "unknown";
    endcase
  endfunction

endpackage
/* verilator coverage_on */
