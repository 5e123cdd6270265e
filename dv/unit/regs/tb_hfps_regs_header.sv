/* verilator coverage_off */
module tb_hfps_regs_header;
  import hfps_pkg::*;

  import "DPI-C" function int hfps_header_offset(input int index);
  import "DPI-C" function int hfps_header_constant(input int index);
  import "DPI-C" function int hfps_header_cpl_offset(input int field);
  import "DPI-C" function int hfps_header_status_field(input int index);
  import "DPI-C" function int hfps_header_desc_word(
    input int mode, input int format, input int sx, input int sy, input int sz, input int scale,
    input int n, input int m, input int start, input int k, input int radius_sq, input int ox,
    input int oy, input int oz, input int tag, input int input_base, input int page_coord_base,
    input int page_dist_base, input int sample_base, input int coord_out_base,
    input int group_base, input int word);

  int errors = 0;

  task automatic check(input string what, input longint got, input longint expected);
    if (got != expected) begin
      errors++;
      $error("%s: header has 0x%0h, design has 0x%0h", what, got, expected);
    end
  endtask

  // offsets in the order of the C table
  localparam logic [11:0] Offsets[33] = '{
    RegId, RegVersion, RegDringBaseLo, RegDringBaseHi, RegDringSize, RegDringProd, RegDringCons,
    RegCringBaseLo, RegCringBaseHi, RegCringSize, RegCringProd, RegCringCons, RegIrqStatus,
    RegIrqEnable, RegStatus, RegAbort, RegCheckpoint, RegResume, RegCplErrTag, RegCplErrStatus,
    RegBusErrInfo, RegBusErrAddrLo, RegBusErrAddrHi, RegJobTag, RegIteration, RegDbgCtrl,
    RegDbgAddr, RegDbgStatus, RegDbgData0, RegDbgData1, RegDbgData2, RegPerfBase, RegBuildTag
  };

  // STATUS fields as the register table places them: bits 0, 1, 2, 6:4, 8, 9, 10, 11, 14:12
  localparam int unsigned StatusFields[11] = '{
    32'h1, 32'h2, 32'h4, 32'h70, 32'h100, 32'h200, 32'h400, 32'h800, 32'h7000, 4, 12
  };

  function automatic int unsigned design_constant(int index);
    int unsigned table_values[64];
    int i;
    i = 0;
    table_values[i++] = IdValue;
    table_values[i++] = VersionValue;
    table_values[i++] = PerfCounters;
    table_values[i++] = RegPerfBase + 4 * (PerfCounters - 1);
    table_values[i++] = StatusOk;
    table_values[i++] = StatusOkDrops;
    table_values[i++] = StatusDescError;
    table_values[i++] = StatusBusError;
    table_values[i++] = StatusCubeOverflow;
    table_values[i++] = StatusPageOverflow;
    table_values[i++] = StatusFewPoints;
    table_values[i++] = StatusAborted;
    table_values[i++] = ClientDesc;
    table_values[i++] = ClientIngest;
    table_values[i++] = ClientBuild;
    table_values[i++] = ClientCacheFill;
    table_values[i++] = ClientCacheWb;
    table_values[i++] = ClientOut;
    table_values[i++] = ModeFps;
    table_values[i++] = ModeBall;
    table_values[i++] = ModeKnn;
    table_values[i++] = FmtFp32;
    table_values[i++] = FmtInt16;
    table_values[i++] = PhaseIdle;
    table_values[i++] = PhaseClear;
    table_values[i++] = PhaseBuild;
    table_values[i++] = PhaseSample;
    table_values[i++] = PhaseGroup;
    table_values[i++] = PhaseFinish;
    table_values[i++] = PhaseDrain;
    table_values[i++] = DbgOccBitmap;
    table_values[i++] = DbgOccPointer;
    table_values[i++] = DbgPageTable;
    table_values[i++] = DbgNextPage;
    table_values[i++] = DbgPageBox;
    table_values[i++] = DbgLevel0;
    table_values[i++] = DbgLevel1;
    table_values[i++] = DbgLevel2;
    table_values[i++] = DbgLevel3;
    table_values[i++] = DbgTop;
    table_values[i++] = DbgLeaf;
    table_values[i++] = DbgPageDist;
    table_values[i++] = PerfCyclesBuild;
    table_values[i++] = PerfCyclesSample;
    table_values[i++] = PerfCyclesGroup;
    table_values[i++] = PerfCyclesFinish;
    table_values[i++] = PerfReadBuild;
    table_values[i++] = PerfReadSample;
    table_values[i++] = PerfReadGroup;
    table_values[i++] = PerfWriteBuild;
    table_values[i++] = PerfWriteSample;
    table_values[i++] = PerfWriteGroup;
    table_values[i++] = PerfDistEvals;
    table_values[i++] = PerfCacheHits;
    table_values[i++] = PerfCacheMisses;
    table_values[i++] = PerfIterations;
    table_values[i++] = PerfCyclesJob;
    table_values[i++] = PerfWriteFinish;
    table_values[i++] = DescBytes;
    table_values[i++] = CplBytes;
    table_values[i++] = ClientReadback;
    table_values[i++] = PhaseWait;
    if (index >= i) begin
      return 32'hFFFF_FFFF;
    end
    return table_values[index];
  endfunction

  initial begin
    int index;
    desc_mem_t desc;
    cpl_t cpl;
    logic [511:0] desc_bits;

    // register offsets
    for (index = 0; index < 33; index++) begin
      check($sformatf("offset %0d", index), hfps_header_offset(index), Offsets[index]);
    end
    check("offset table end", hfps_header_offset(33), -1);

    // STATUS fields, the phase fields also against the phase type's width
    for (index = 0; index < 11; index++) begin
      check($sformatf("status field %0d", index), hfps_header_status_field(index),
            StatusFields[index]);
    end
    check("status field table end", hfps_header_status_field(11), -1);
    check("phase field width", $countones(hfps_header_status_field(3)), $bits(phase_e));
    check("build phase field width", $countones(hfps_header_status_field(8)), $bits(phase_e));

    // constants
    index = 0;
    while (design_constant(index) != 32'hFFFF_FFFF) begin
      check($sformatf("constant %0d", index), hfps_header_constant(index), design_constant(index));
      index++;
    end
    check("constant table end", hfps_header_constant(index), -1);
    if (index != 62) begin
      errors++;
      $error("only %0d constants compared", index);
    end

    // descriptor layout, random fields packed by the header and by desc_mem_t
    for (int trial = 0; trial < 200; trial++) begin
      desc = '0;
      desc.mode = 2'($urandom);
      desc.format = 1'($urandom);
      desc.sx = 4'($urandom);
      desc.sy = 4'($urandom);
      desc.sz = 4'($urandom);
      desc.scale = 8'($urandom);
      desc.n = 18'($urandom);
      desc.m = 18'($urandom);
      desc.start = 17'($urandom);
      desc.k = 7'($urandom);
      desc.radius_sq = $urandom;
      desc.ox = 16'($urandom);
      desc.oy = 16'($urandom);
      desc.oz = 16'($urandom);
      desc.tag = $urandom;
      desc.input_base = $urandom;
      desc.page_coord_base = $urandom;
      desc.page_dist_base = $urandom;
      desc.sample_base = $urandom;
      desc.coord_out_base = $urandom;
      desc.group_base = $urandom;
      desc_bits = desc;
      for (int word = 0; word < 16; word++) begin
        check($sformatf("descriptor word %0d", word),
              $unsigned(hfps_header_desc_word(
                  int'(desc.mode), int'(desc.format), int'(desc.sx), int'(desc.sy), int'(desc.sz),
                  int'($signed(desc.scale)), int'(desc.n), int'(desc.m), int'(desc.start),
                  int'(desc.k), int'(desc.radius_sq), int'($signed(desc.ox)),
                  int'($signed(desc.oy)), int'($signed(desc.oz)), int'(desc.tag),
                  int'(desc.input_base), int'(desc.page_coord_base), int'(desc.page_dist_base),
                  int'(desc.sample_base), int'(desc.coord_out_base), int'(desc.group_base), word)),
              desc_bits[32*word+:32]);
      end
    end

    // completion record layout, located by setting one field at a time
    cpl = '0;
    cpl.tag = '1;
    check("cpl tag", hfps_header_cpl_offset(0) * 8, lowest_set(cpl));
    cpl = '0;
    cpl.status = '1;
    check("cpl status", hfps_header_cpl_offset(1) * 8, lowest_set(cpl));
    check("cpl status mask", hfps_header_cpl_offset(9), (1 << $bits(cpl.status)) - 1);
    cpl = '0;
    cpl.client = '1;
    check("cpl client", hfps_header_cpl_offset(1) * 8 + hfps_header_cpl_offset(8), lowest_set(cpl));
    cpl = '0;
    cpl.admitted = '1;
    check("cpl admitted", hfps_header_cpl_offset(2) * 8, lowest_set(cpl));
    cpl = '0;
    cpl.crop_drops = '1;
    check("cpl crop", hfps_header_cpl_offset(3) * 8, lowest_set(cpl));
    cpl = '0;
    cpl.nan_drops = '1;
    check("cpl nan", hfps_header_cpl_offset(4) * 8, lowest_set(cpl));
    cpl = '0;
    cpl.samples = '1;
    check("cpl samples", hfps_header_cpl_offset(5) * 8, lowest_set(cpl));
    cpl = '0;
    cpl.cycles = '1;
    check("cpl cycles", hfps_header_cpl_offset(6) * 8, lowest_set(cpl));
    cpl = '0;
    cpl.err_addr = '1;
    check("cpl error address", hfps_header_cpl_offset(7) * 8, lowest_set(cpl));
    check("cpl size", $bits(cpl_t), CplBytes * 8);
    check("desc size", $bits(desc_mem_t), DescBytes * 8);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  function automatic int lowest_set(logic [255:0] bits);
    for (int i = 0; i < 256; i++) begin
      if (bits[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

endmodule
/* verilator coverage_on */
