/* verilator coverage_off */
// binning reference, written from the Morton and page rules of the design manual
package build_model_pkg;
  import hfps_pkg::*;

  class build_model;
    int sx;
    int sy;
    int sz;
    int cube_limit;
    int page_limit;
    int lanes;

    // cube code to page-table index, in allocation order
    int cube_ptr[int];
    int cube_code[$];
    int head[$];
    int tail[$];
    int fill[$];

    // per page
    int next_page[$];
    // three entries per page, x then y then z
    int box_lo[$];
    int box_hi[$];
    int page_points[$];

    // per admitted point, in input order
    int point_page[$];
    int point_slot[$];
    point_t point_of[$];

    bit fault;
    status_e status;
    int dropped;

    function new(int split_x, int split_y, int split_z);
      sx = split_x;
      sy = split_y;
      sz = split_z;
      cube_limit = 1 << CubePtrBits;
      page_limit = 1 << PageBits;
      lanes = Lanes;
      fault = 0;
      status = StatusOk;
      dropped = 0;
    endfunction

    function automatic int split_of(int axis);
      return (axis == 0) ? sx : (axis == 1) ? sy : sz;
    endfunction

    function automatic int width_of(int axis);
      return (axis == 2) ? ZBits : XBits;
    endfunction

    function automatic int coord_of(point_t p, int axis);
      return (axis == 0) ? int'(p.pos.x) : (axis == 1) ? int'(p.pos.y) : int'(p.pos.z);
    endfunction

    // rounds 0 to 7, within a round x then y then z while the axis has bits left
    function automatic int code_of(point_t p);
      int code = 0;
      int position = 0;
      for (int round = 0; round < 8; round++) begin
        for (int axis = 0; axis < 3; axis++) begin
          if (round < split_of(axis)) begin
            int cube = coord_of(p, axis) >> (width_of(axis) - split_of(axis));
            code |= ((cube >> round) & 1) << position;
            position++;
          end
        end
      end
      return code;
    endfunction

    // cube coordinates of a code, the inverse of code_of
    function automatic void cube_of(int code, output int cube[3]);
      int position = 0;
      cube[0] = 0;
      cube[1] = 0;
      cube[2] = 0;
      for (int round = 0; round < 8; round++) begin
        for (int axis = 0; axis < 3; axis++) begin
          if (round < split_of(axis)) begin
            cube[axis] |= ((code >> position) & 1) << round;
            position++;
          end
        end
      end
    endfunction

    // a point anywhere inside the cube of the given code
    function automatic point_t point_in(int code, int index);
      int cube[3];
      int value[3];
      point_t p;
      cube_of(code, cube);
      for (int axis = 0; axis < 3; axis++) begin
        int inner = width_of(axis) - split_of(axis);
        value[axis] = (cube[axis] << inner) | $urandom_range((1 << inner) - 1);
      end
      p.index = IdxBits'(index);
      p.pos.x = XBits'(value[0]);
      p.pos.y = YBits'(value[1]);
      p.pos.z = ZBits'(value[2]);
      return p;
    endfunction

    function automatic int offset_of(point_t p, int axis);
      int inner = width_of(axis) - split_of(axis);
      int shift = (inner > 8) ? inner - 8 : 0;
      return (coord_of(p, axis) & ((1 << inner) - 1)) >> shift;
    endfunction

    function automatic int new_page(int prev);
      int page = next_page.size();
      next_page.push_back(-1);
      page_points.push_back(0);
      for (int axis = 0; axis < 3; axis++) begin
        box_lo.push_back(255);
        box_hi.push_back(0);
      end
      if (prev >= 0) next_page[prev] = page;
      return page;
    endfunction

    function automatic void add(point_t p);
      int code;
      int ptr;
      int page;
      int slot;
      if (fault) begin
        dropped++;
        return;
      end
      code = code_of(p);
      if (!cube_ptr.exists(code)) begin
        if (cube_code.size() == cube_limit) begin
          fault  = 1;
          status = StatusCubeOverflow;
          dropped++;
          return;
        end
        if (next_page.size() == page_limit) begin
          fault  = 1;
          status = StatusPageOverflow;
          dropped++;
          return;
        end
        ptr = cube_code.size();
        cube_ptr[code] = ptr;
        cube_code.push_back(code);
        page = new_page(-1);
        head.push_back(page);
        tail.push_back(page);
        fill.push_back(0);
      end
      ptr = cube_ptr[code];
      if (fill[ptr] == lanes) begin
        if (next_page.size() == page_limit) begin
          fault  = 1;
          status = StatusPageOverflow;
          dropped++;
          return;
        end
        tail[ptr] = new_page(tail[ptr]);
        fill[ptr] = 0;
      end
      page = tail[ptr];
      slot = fill[ptr];
      fill[ptr]++;
      page_points[page]++;
      for (int axis = 0; axis < 3; axis++) begin
        int offset = offset_of(p, axis);
        if (offset < box_lo[3*page+axis]) box_lo[3*page+axis] = offset;
        if (offset > box_hi[3*page+axis]) box_hi[3*page+axis] = offset;
      end
      point_page.push_back(page);
      point_slot.push_back(slot);
      point_of.push_back(p);
    endfunction

    function automatic box_t box_of(int page);
      box_t b;
      b.xmin = 8'(box_lo[3*page+0]);
      b.xmax = 8'(box_hi[3*page+0]);
      b.ymin = 8'(box_lo[3*page+1]);
      b.ymax = 8'(box_hi[3*page+1]);
      b.zmin = 8'(box_lo[3*page+2]);
      b.zmax = 8'(box_hi[3*page+2]);
      return b;
    endfunction

    function automatic ptab_entry_t entry_of(int ptr);
      ptab_entry_t e;
      e.head = PageBits'(head[ptr]);
      e.tail = PageBits'(tail[ptr]);
      e.fill = $bits(e.fill)'(fill[ptr]);
      e.box  = box_of(tail[ptr]);
      return e;
    endfunction

    function automatic int pages();
      return next_page.size();
    endfunction

    function automatic int cubes();
      return cube_code.size();
    endfunction
  endclass

endpackage
/* verilator coverage_on */
