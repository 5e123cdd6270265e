  // ball query and kNN at the limits of the squared radius

  localparam longint unsigned LIMITS_MAX_SQ = 2 * 64'd32767 * 64'd32767 + 64'd2047 * 64'd2047;
  localparam longint unsigned LIMITS_PAIR_LOW = 64'd11184810;
  localparam longint unsigned LIMITS_PAIR_HIGH = 64'd2147483659;
  localparam int LIMITS_RANDOM_POINTS = 16;
  localparam longint unsigned LIMITS_JOB_CYCLES = 400_000;

  typedef struct {
    int q[3];
    int tie[3];
    bit nan_x;
    bit inf_z;
    bit nan_intensity;
  } limits_point_t;

  typedef struct {
    bit admitted;
    bit nan_drop;
    longint q[3];
  } limits_quant_t;

  typedef struct {
    longint unsigned radius2;
    int k;
    int m;
    int format;
    int scale;
  } limits_case_t;

  limits_point_t limits_points[$];
  limits_quant_t limits_quant[$];

  // a tie of +1 or -1 places an fp32 coordinate half a unit above or below its value before rounding
  function automatic void limits_add(int x, int y, int z, int tie_x = 0, int tie_y = 0,
                                     int tie_z = 0);
    limits_point_t point;
    point.q = '{x, y, z};
    point.tie = '{tie_x, tie_y, tie_z};
    point.nan_x = 0;
    point.inf_z = 0;
    point.nan_intensity = 0;
    limits_points.push_back(point);
  endfunction

  // pairs one below, at and one above two chosen squared distances, one of them above 2^31, and
  // the ends of three diagonals of the coordinate range at the largest squared distance
  task automatic limits_make_scene();
    int near_offsets[3][3] = '{'{2794, 1503, 1058}, '{3328, 149, 295}, '{3155, 885, 669}};
    limits_points.delete();

    // corner A and the near pairs
    limits_add(0, 0, 0);
    limits_add(32768, 5, 5);
    limits_add(32767, 32767, 2047);
    limits_add(0, 0, 0, -1, 0, 0);
    limits_add(1, 0, 0);
    limits_points[4].nan_intensity = 1;
    limits_add(0, 1, 1);
    limits_add(32767, 32767, 2046, 0, 0, 1);
    foreach (near_offsets[i]) limits_add(near_offsets[i][0], near_offsets[i][1], near_offsets[i][2]);

    // pairs above 2^31 from A
    limits_add(32767, 32765, 512);
    limits_add(32767, 32721, 1773);
    limits_add(32762, 32750, 1254);

    // cropped by rounding in fp32, by value in int16
    limits_add(100, 200, 2048, 0, 0, -1);

    // corner B and its near pairs
    limits_add(32767, 32767, 2047);
    limits_add(400, -1, 7, 0, 1, 0);
    foreach (near_offsets[i])
      limits_add(32767 - near_offsets[i][0], 32767 - near_offsets[i][1], 2047 - near_offsets[i][2]);

    // two more diagonals
    limits_add(32767, 0, 0);
    limits_add(0, 32767, 2047);
    limits_add(0, 32767, 0);
    limits_add(32767, 0, 2047);

    // dropped in fp32 only
    limits_add(5000, 6000, 700);
    limits_points[limits_points.size() - 1].nan_x = 1;
    limits_add(7000, 8000, 900);
    limits_points[limits_points.size() - 1].inf_z = 1;

    repeat (LIMITS_RANDOM_POINTS)
      limits_add($urandom_range(32767), $urandom_range(32767), $urandom_range(2047));
  endtask

  // exact single-precision bits of value4 / 4 * 2^exponent, for |value4| below 2^24
  function automatic logic [31:0] limits_float_bits(longint value4, int exponent);
    longint unsigned magnitude = (value4 < 0) ? -value4 : value4;
    int top = 63;
    if (magnitude == 0) return 32'h0;
    while (!magnitude[top]) top--;
    return {value4 < 0, 8'(top + exponent - 2 + 127), 23'((magnitude << (23 - top)) & 64'h7F_FFFF)};
  endfunction

  // round(v * 2^scale) with ties to even, in integers
  function automatic longint limits_fp32_round(logic [31:0] bits, int scale);
    longint unsigned mantissa = (bits[30:23] == 0) ? {41'd0, bits[22:0]} : {40'd0, 1'b1, bits[22:0]};
    int shift = ((bits[30:23] == 0) ? 1 : int'(bits[30:23])) - 150 + scale;
    longint unsigned whole;
    if (shift >= 0) begin
      whole = (shift > 40) ? 64'd1 << 40 : mantissa << shift;
    end else if (shift < -40) begin
      whole = 0;
    end else begin
      longint unsigned rest, half;
      whole = mantissa >> -shift;
      rest = mantissa - (whole << -shift);
      half = 64'd1 << (-shift - 1);
      if (rest > half || (rest == half && whole[0])) whole++;
    end
    return bits[31] ? -longint'(whole) : longint'(whole);
  endfunction

  task automatic limits_load(job_t job);
    int origin[3] = '{job.ox, job.oy, job.oz};
    foreach (limits_points[i]) begin
      limits_point_t point = limits_points[i];
      if (job.format == FMT_INT16) begin
        int value[3];
        foreach (value[axis]) value[axis] = point.q[axis] + origin[axis];
        dram_write32(job.input_addr + 8 * longint'(i), {value[1][15:0], value[0][15:0]});
        dram_write32(job.input_addr + 8 * longint'(i) + 4, {16'($urandom), value[2][15:0]});
      end else begin
        longint unsigned record = job.input_addr + 16 * longint'(i);
        for (int axis = 0; axis < 3; axis++) begin
          longint target = longint'(point.q[axis]) + origin[axis];
          longint value4 = 4 * target;
          if (point.tie[axis] != 0) value4 += 2 * point.tie[axis];
          else if (target % 2 == 0 && $urandom_range(3) == 0) value4 += $urandom_range(1) ? 2 : -2;
          else value4 += int'($urandom_range(2)) - 1;
          dram_write32(record + 4 * axis, limits_float_bits(value4, -job.scale));
        end
        if (point.nan_x) dram_write32(record, 32'h7FC0_0001);
        if (point.inf_z) dram_write32(record + 8, 32'h7F80_0000);
        dram_write32(record + 12, point.nan_intensity ? 32'hFFC0_0000 : $urandom);
      end
    end
  endtask

  // quantization of the records in memory, apart from the model
  task automatic limits_quantize(job_t job, output int admitted, output int crop, output int nan);
    int origin[3] = '{job.ox, job.oy, job.oz};
    longint limit[3] = '{32767, 32767, 2047};
    limits_quant.delete();
    admitted = 0;
    crop = 0;
    nan = 0;
    for (int i = 0; i < job.n; i++) begin
      limits_quant_t point;
      point.nan_drop = 0;
      for (int axis = 0; axis < 3; axis++) begin
        if (job.format == FMT_INT16) begin
          logic [31:0] word = dram_read32(job.input_addr + 8 * longint'(i) + 4 * (axis / 2));
          logic signed [15:0] value = (axis == 1) ? word[31:16] : word[15:0];
          point.q[axis] = longint'(value) - origin[axis];
        end else begin
          logic [31:0] bits = dram_read32(job.input_addr + 16 * longint'(i) + 4 * axis);
          if (bits[30:23] == 8'hFF) point.nan_drop = 1;
          point.q[axis] = limits_fp32_round(bits, job.scale) - origin[axis];
        end
      end
      point.admitted = !point.nan_drop;
      foreach (limit[axis])
        if (point.q[axis] < 0 || point.q[axis] > limit[axis]) point.admitted = 0;
      if (point.nan_drop) nan++;
      else if (!point.admitted) crop++;
      else admitted++;
      limits_quant.push_back(point);
    end
  endtask

  function automatic longint unsigned limits_dist2(int a, int b);
    longint unsigned sum = 0;
    for (int axis = 0; axis < 3; axis++) begin
      longint delta = limits_quant[a].q[axis] - limits_quant[b].q[axis];
      sum += delta * delta;
    end
    return sum;
  endfunction

  // the scene as quantized here must be the one drawn, and the model must read it the same way
  task automatic limits_check_scene(job_t job, string label);
    int bad = 0;
    longint unsigned pair_low[3], pair_high[3];
    for (int i = 0; i < job.n; i++) begin
      limits_point_t point = limits_points[i];
      bit dropped = job.format == FMT_FP32 && (point.nan_x || point.inf_z);
      bit outside = point.q[0] < 0 || point.q[0] > 32767 || point.q[1] < 0 ||
                    point.q[1] > 32767 || point.q[2] < 0 || point.q[2] > 2047;
      check(limits_quant[i].admitted == !(dropped || outside),
            $sformatf("%s: record %0d quantized as %s", label, i,
                      limits_quant[i].admitted ? "admitted" : "dropped"));
      if (!limits_quant[i].admitted) continue;
      for (int axis = 0; axis < 3; axis++)
        if (limits_quant[i].q[axis] != point.q[axis]) bad++;
      if (ref_admitted(i) == 0 || ref_coord(i, 0) != limits_quant[i].q[0] ||
          ref_coord(i, 1) != limits_quant[i].q[1] || ref_coord(i, 2) != limits_quant[i].q[2]) begin
        bad++;
        fail($sformatf("%s: record %0d is (%0d, %0d, %0d) here, model %0d (%0d, %0d, %0d)", label, i,
                       limits_quant[i].q[0], limits_quant[i].q[1], limits_quant[i].q[2],
                       ref_admitted(i), ref_coord(i, 0), ref_coord(i, 1), ref_coord(i, 2)));
      end
    end
    for (int i = 0; i < job.n; i++)
      if (!limits_quant[i].admitted && ref_admitted(i) != 0) begin
        bad++;
        fail($sformatf("%s: record %0d is dropped here and admitted by the model", label, i));
      end
    check(bad == 0, $sformatf("%s: %0d coordinates differ from the scene or the model", label, bad));

    // the chosen pairs, here and in the model
    bad = 0;
    for (int i = 0; i < 3; i++) begin
      pair_low[i] = LIMITS_PAIR_LOW - 1 + i;
      pair_high[i] = LIMITS_PAIR_HIGH - 1 + i;
      check(limits_dist2(0, 7 + i) == pair_low[i] && limits_dist2(2, 16 + i) == pair_low[i] &&
            limits_dist2(0, 10 + i) == pair_high[i],
            $sformatf("%s: chosen pair %0d is not at its squared distance", label, i));
    end
    check(limits_dist2(0, 2) == LIMITS_MAX_SQ && limits_dist2(19, 20) == LIMITS_MAX_SQ &&
          limits_dist2(21, 22) == LIMITS_MAX_SQ,
          $sformatf("%s: opposite corners are not at %0d", label, LIMITS_MAX_SQ));
    for (int a = 0; a < job.n; a++) begin
      if (!limits_quant[a].admitted) continue;
      for (int b = a; b < job.n; b++)
        if (limits_quant[b].admitted && ref_dist2(a, b) != limits_dist2(a, b)) begin
          bad++;
          if (bad <= mismatch_limit)
            fail($sformatf("%s: squared distance of %0d and %0d is %0d, model %0d", label, a, b,
                           limits_dist2(a, b), ref_dist2(a, b)));
        end
    end
    check(bad == 0, $sformatf("%s: %0d squared distances differ from the model", label, bad));
  endtask

  // some sample must have a point at r2 or one above it, or every pair must be in range
  function automatic bit limits_boundary(job_t job, longint unsigned radius2);
    longint unsigned largest = 0;
    for (int j = 0; j < job.m; j++) begin
      for (int i = 0; i < job.n; i++) begin
        longint unsigned d;
        if (!limits_quant[i].admitted) continue;
        d = limits_dist2(ref_sample(j), i);
        if (d == radius2 || d == radius2 + 1) return 1;
        if (d > largest) largest = d;
      end
    end
    return radius2 >= LIMITS_MAX_SQ && largest == LIMITS_MAX_SQ;
  endfunction

  // row j of the group table from the model's sample j and the quantization here
  function automatic void limits_row(job_t job, int center, output int row[64]);
    int count = 0;
    longint unsigned key[64];
    row = '{default: -1};
    if (job.mode == MODE_BALL) begin
      for (int i = 0; i < job.n && count < job.k; i++) begin
        if (limits_quant[i].admitted && limits_dist2(i, center) <= job.radius2) begin
          row[count] = i;
          count++;
        end
      end
    end else begin
      for (int i = 0; i < job.n; i++) begin
        longint unsigned candidate;
        int slot;
        if (!limits_quant[i].admitted) continue;
        candidate = (limits_dist2(i, center) << 17) | longint'(i);
        if (count == job.k && candidate >= key[job.k - 1]) continue;
        if (count < job.k) begin
          slot = count;
          count++;
        end else begin
          slot = job.k - 1;
        end
        while (slot > 0 && key[slot - 1] > candidate) begin
          key[slot] = key[slot - 1];
          slot--;
        end
        key[slot] = candidate;
      end
      for (int s = 0; s < count; s++) row[s] = int'(key[s] & 64'h1FFFF);
    end
    for (int s = count; s < job.k; s++) row[s] = row[0];
  endfunction

  task automatic limits_check_groups(job_t job, string label);
    int bad = 0;
    int model_bad = 0;
    for (int j = 0; j < job.m; j++) begin
      int row[64];
      limits_row(job, ref_sample(j), row);
      for (int s = 0; s < job.k; s++) begin
        int unsigned got = dram_read32(job.group_addr + 4 * (longint'(j) * job.k + s));
        if (ref_group(j, s) != row[s]) begin
          model_bad++;
          if (model_bad <= mismatch_limit)
            fail($sformatf("%s: row %0d slot %0d is %0d here and %0d in the model", label, j, s,
                           row[s], ref_group(j, s)));
        end
        if (got != row[s]) begin
          bad++;
          if (bad <= mismatch_limit)
            fail($sformatf("%s: row %0d (sample %0d) slot %0d is %0d, expected %0d", label, j,
                           ref_sample(j), s, got, row[s]));
        end
      end
    end
    check(model_bad == 0, $sformatf("%s: %0d group entries of the model differ from the rule", label,
                                    model_bad));
    check(bad == 0, $sformatf("%s: %0d group entries differ from the rule", label, bad));
  endtask

  task automatic limits_job(output job_t job, input int slot, input limits_case_t spec,
                            input int mode, input int split);
    int admitted, crop, nan;
    job = default_job(slot);
    job.mode = mode;
    job.format = spec.format;
    job.scale = spec.scale;
    apply_split(job, split);
    if (spec.format == FMT_INT16) begin
      job.ox = -32768;
      job.oy = -1;
      job.oz = -2048;
    end else begin
      job.ox = -20000;
      job.oy = -7;
      job.oz = 100;
    end
    job.n = limits_points.size();
    job.start = 0;
    job.k = spec.k;
    job.radius2 = 32'(spec.radius2);
    job.tag = 32'h4C00_0000 + (mode << 16) + slot;
    limits_load(job);
    limits_quantize(job, admitted, crop, nan);
    job.m = (spec.m > 0 && spec.m < admitted) ? spec.m : admitted;
  endtask

  task automatic limits_run(limits_case_t cases[$], int mode);
    int splits[3] = '{773, 881, 665};
    job_t jobs[$];
    int serials[$];
    check(cases.size() > 0 && cases.size() < 16, "the ring holds the jobs of one doorbell");
    program_rings(16, 16);
    limits_make_scene();
    foreach (cases[c]) begin
      job_t job;
      limits_job(job, c, cases[c], mode, splits[c % 3]);
      serials.push_back(job_serial);
      post_desc(job);
      jobs.push_back(job);
      $display("job %0d: mode %0d format %0d scale %0d n %0d m %0d k %0d r2 %0d (%h)", c, job.mode,
               job.format, job.scale, job.n, job.m, job.k, cases[c].radius2, job.radius2);
    end
    ring_doorbell();

    foreach (jobs[c]) begin
      cpl_t cpl;
      int unsigned perf[16];
      int admitted, crop, nan;
      string label = $sformatf("job %0d r2 %h", c, jobs[c].radius2);
      wait_record(cpl, LIMITS_JOB_CYCLES);
      if (cpl.status < 0) return;
      read_perf(perf);
      $display("%s: record at cycle %0d, status %0d, %0d cycles: build %0d, sampling %0d, grouping %0d, finish %0d",
               label, cycle, cpl.status, cpl.cycles, perf[PERF_CYC_BUILD], perf[PERF_CYC_SAMPLE],
               perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE]);
      check(cpl.tag == jobs[c].tag, $sformatf("%s: record tag %h, expected %h", label, cpl.tag,
                                              jobs[c].tag));
      check_job(jobs[c], serials[c], cpl);
      limits_quantize(jobs[c], admitted, crop, nan);
      check(cpl.status == ((crop + nan > 0) ? STS_OK_DROPS : STS_OK) && cpl.admitted == admitted &&
            cpl.crop == crop && cpl.nan == nan,
            $sformatf("%s: status %0d with counts %0d/%0d/%0d, expected %0d/%0d/%0d", label,
                      cpl.status, cpl.admitted, cpl.crop, cpl.nan, admitted, crop, nan));
      limits_check_scene(jobs[c], label);
      check(ref_sample(0) == 0 && (jobs[c].m < 2 || ref_sample(1) == 2),
            $sformatf("%s: the model samples %0d and %0d first, not both corners", label,
                      ref_sample(0), ref_sample(1)));
      if (mode == MODE_BALL)
        check(limits_boundary(jobs[c], cases[c].radius2),
              $sformatf("%s: no sample has a point at r2 or one above it", label));
      limits_check_groups(jobs[c], label);
    end
    expect_idle_status();
  endtask

  // an M of zero samples every admitted point
  function automatic limits_case_t limits_case(longint unsigned radius2, int k, int m, int format,
                                               int scale = 0);
    limits_case_t spec;
    spec.radius2 = radius2;
    spec.k = k;
    spec.m = m;
    spec.format = format;
    spec.scale = scale;
    return spec;
  endfunction

  // Every limit in both formats. Rows of the corners cover every chosen pair, and a query that
  // spans the whole grid takes about 2,000 cycles, so only the smallest radii sample every point.
  task automatic test_limits_ball();
    longint unsigned radii[12] = '{
        0, 1, LIMITS_PAIR_LOW - 1, LIMITS_PAIR_LOW, LIMITS_PAIR_LOW + 1, LIMITS_PAIR_HIGH - 1,
        LIMITS_PAIR_HIGH, LIMITS_PAIR_HIGH + 1, LIMITS_MAX_SQ - 1, LIMITS_MAX_SQ,
        LIMITS_MAX_SQ + 1, 64'hFFFF_FFFF};
    for (int format = FMT_FP32; format <= FMT_INT16; format++) begin
      limits_case_t cases[$];
      foreach (radii[r]) begin
        int k = (radii[r] > LIMITS_MAX_SQ) ? 16 + r + format : 64;
        int m = (radii[r] <= 1) ? 0 : 4;
        cases.push_back(limits_case(radii[r], k, m, format, (r % 2) ? 3 : -2));
      end
      limits_run(cases, MODE_BALL);
    end
  endtask

  // The radius field of a kNN job holds the same limits and must not matter. At K = 64 every
  // admitted point is in the row and the query walks the whole grid, so only corner A is sampled.
  task automatic test_limits_knn();
    longint unsigned radii[6] = '{0, 1, LIMITS_MAX_SQ - 1, LIMITS_MAX_SQ, LIMITS_MAX_SQ + 1,
                                  64'hFFFF_FFFF};
    limits_case_t cases[$];
    foreach (radii[r]) cases.push_back(limits_case(radii[r], 64, 1, r % 2, 3));
    cases.push_back(limits_case(0, 5, 4, FMT_INT16));
    cases.push_back(limits_case(1, 7, 4, FMT_FP32, -2));
    limits_run(cases, MODE_KNN);
  endtask

  task automatic run_limits_test(string name, output bit found);
    found = 1;
    case (name)
      "limits_ball": test_limits_ball();
      "limits_knn": test_limits_knn();
      default: found = 0;
    endcase
  endtask
