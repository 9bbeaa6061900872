// Expected deblocking of one picture

  function automatic int clip3(input int low, input int high, input int value);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int blk_index(input int x, input int y);
    return (y / 2) * 8 + (x / 2) * 4 + (y % 2) * 2 + (x % 2);
  endfunction

  function automatic bit is_intra(input int addr);
    return ctrls[addr].rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16, MB_IPCM};
  endfunction

  function automatic bit is_concealed(input int addr);
    return ctrls[addr].conceal != CONCEAL_NONE || ctrls[addr].rec.emap == EMAP_CONCEALED;
  endfunction

  // The top macroblock of a pair sets the kind of both, and a concealed top makes a frame pair
  function automatic bit is_field_mb(input int addr);
    int top;
    if (!mbaff) return 0;
    top = addr - addr % 2;
    return ctrls[top].rec.field && !is_concealed(top);
  endfunction

  function automatic int filter_qp(input int addr);
    return ctrls[addr].rec.mb_class == MB_IPCM ? 0 : int'(ctrls[addr].rec.qp);
  endfunction

  // Picture a block refers to, as serial and parity; a field macroblock of an
  // MBAFF frame names a field of entry ref_idx >> 1
  function automatic int ref_pic(input int addr, input int blk, input int list);
    int slice;
    int index;
    slice = mb_slice[addr];
    index = motions[addr].blocks[blk].ref_idx[list];
    if (is_field_mb(addr)) begin
      int parity;
      parity = (index % 2) ^ (mb_y_of(addr) % 2);
      return serials[slice][list][index/2] * 4 + (parity ? 2 : 1);
    end
    return serials[slice][list][index] * 4 + parities[slice][list][index];
  endfunction

  function automatic bit far(input mv_t a, input mv_t b, input bit field);
    int dx;
    int dy;
    dx = int'(a.x) - int'(b.x);
    dy = int'(a.y) - int'(b.y);
    return dx >= 4 || dx <= -4 || dy >= (field ? 2 : 4) || dy <= (field ? -2 : -4);
  endfunction

  // Motion part of the boundary strength (8.7.2.1)
  function automatic bit motion_boundary(input int pa, input int pb, input int qa, input int qb, input bit field);
    int np;
    int nq;
    int p_ref[2];
    int q_ref[2];
    mv_t p_mv[2];
    mv_t q_mv[2];
    logic [1:0] pf;
    logic [1:0] qf;
    pf = is_intra(pa) ? 2'b00 : motions[pa].blocks[pb].pred_flags;
    qf = is_intra(qa) ? 2'b00 : motions[qa].blocks[qb].pred_flags;
    np = int'(pf[0]) + int'(pf[1]);
    nq = int'(qf[0]) + int'(qf[1]);
    if (np != nq) return 1;
    if (np == 1) begin
      int lp;
      int lq;
      lp = pf[0] ? 0 : 1;
      lq = qf[0] ? 0 : 1;
      if (ref_pic(pa, pb, lp) != ref_pic(qa, qb, lq)) return 1;
      return far(motions[pa].blocks[pb].mv[lp], motions[qa].blocks[qb].mv[lq], field);
    end
    if (np == 0) return 0;
    for (int l = 0; l < 2; l++) begin
      p_ref[l] = ref_pic(pa, pb, l);
      q_ref[l] = ref_pic(qa, qb, l);
      p_mv[l] = motions[pa].blocks[pb].mv[l];
      q_mv[l] = motions[qa].blocks[qb].mv[l];
    end
    if (!((p_ref[0] == q_ref[0] && p_ref[1] == q_ref[1]) || (p_ref[0] == q_ref[1] && p_ref[1] == q_ref[0]))) return 1;
    if (p_ref[0] != p_ref[1]) begin
      if (p_ref[0] == q_ref[0]) return far(p_mv[0], q_mv[0], field) || far(p_mv[1], q_mv[1], field);
      return far(p_mv[0], q_mv[1], field) || far(p_mv[1], q_mv[0], field);
    end
    return (far(p_mv[0], q_mv[0], field) || far(p_mv[1], q_mv[1], field)) &&
        (far(p_mv[0], q_mv[1], field) || far(p_mv[1], q_mv[0], field));
  endfunction

  // Boundary strength between block pb of p and qb of q. Field macroblocks and
  // field pictures take bS 4 only on vertical macroblock edges.
  function automatic int strength(input int pa, input int pb, input int qa, input int qb, input bit mb_edge,
                                  input bit vertical, input bit field);
    if (is_intra(pa) || is_intra(qa)) return (mb_edge && (vertical || !field)) ? 4 : 3;
    if (ctrls[pa].rec.nonzero[pb] || ctrls[qa].rec.nonzero[qb]) return 2;
    return motion_boundary(pa, pb, qa, qb, field) ? 1 : 0;
  endfunction

  // Strength across an edge between a frame and a field macroblock
  function automatic int mixed_strength(input int pa, input int pb, input int qa, input int qb, input bit vertical);
    if (is_intra(pa) || is_intra(qa)) return vertical ? 4 : 3;
    if (ctrls[pa].rec.nonzero[pb] || ctrls[qa].rec.nonzero[qb]) return 2;
    return 1;
  endfunction

  // Whether a macroblock edge is filtered
  function automatic bit edge_enabled(input int addr, input int neighbor);
    int slice;
    slice = mb_slice[addr];
    if (slice_disable[slice] == 1) return 0;
    if (slice_disable[slice] == 2 && mb_slice[neighbor] != slice) return 0;
    if (is_concealed(addr) != is_concealed(neighbor)) return 0;
    return 1;
  endfunction

  // Filter one line across an edge through the model
  task automatic filter_one(input int plane, input bit vertical, input int x, input int y, input int y_step,
                            input int bs, input int qp_p, input int qp_q, input int addr);
    int s[128];
    int line_bs[16];
    int slice;
    bit is_chroma;
    if (bs == 0) return;
    is_chroma = plane != 0;
    slice = mb_slice[addr];
    for (int i = 0; i < 16; i++) line_bs[i] = 0;
    for (int i = 0; i < 128; i++) s[i] = 0;
    line_bs[0] = bs;
    for (int i = 0; i < 8; i++) begin
      int sx;
      int sy;
      sx = vertical ? x - 4 + i : x;
      sy = vertical ? y : y + (i - 4) * y_step;
      if (!is_chroma) s[i] = luma[sy][sx];
      else if (i >= 2 && i < 6) s[i] = chroma[plane-1][sy][sx];
    end
    ntv_deblock_edge(is_chroma, line_bs, 1, qp_p, qp_q, slice_alpha[slice] * 2, slice_beta[slice] * 2, s);
    for (int i = 0; i < 8; i++) begin
      int sx;
      int sy;
      sx = vertical ? x - 4 + i : x;
      sy = vertical ? y : y + (i - 4) * y_step;
      if (!is_chroma) luma[sy][sx] = s[i];
      else if (i >= 2 && i < 6) chroma[plane-1][sy][sx] = s[i];
    end
  endtask

  function automatic int chroma_qp_of(input int addr, input int component, input int qp);
    int slice;
    slice = mb_slice[addr];
    return ntv_chroma_qp(qp, component == 0 ? slice_cb[slice] : slice_cr[slice]);
  endfunction

  // Frame and field pictures, macroblock by macroblock
  task automatic deblock_mb(input int addr);
    int mx;
    int my;
    int slice;
    bit field;
    mx = addr % width;
    my = addr / width;
    slice = mb_slice[addr];
    field = structure != 0;
    if (slice_disable[slice] == 1) return;
    for (int dir = 0; dir < 2; dir++) begin
      bit vertical;
      int neighbor;
      int bs_edge[4][4];
      vertical = dir == 0;
      neighbor = -1;
      if (vertical && mx > 0 && edge_enabled(addr, addr - 1)) neighbor = addr - 1;
      if (!vertical && my > 0 && edge_enabled(addr, addr - width)) neighbor = addr - width;
      for (int e = 0; e < 4; e++) begin
        for (int k = 0; k < 4; k++) bs_edge[e][k] = 0;
        if (e == 0 && neighbor < 0) continue;
        if (e > 0 && ctrls[addr].rec.transform_8x8 && e % 2 == 1) continue;
        for (int k = 0; k < 4; k++) begin
          int pa;
          int pb;
          int qb;
          pa = e == 0 ? neighbor : addr;
          if (vertical) begin
            pb = blk_index(e == 0 ? 3 : e - 1, k);
            qb = blk_index(e, k);
          end else begin
            pb = blk_index(k, e == 0 ? 3 : e - 1);
            qb = blk_index(k, e);
          end
          bs_edge[e][k] = strength(pa, pb, addr, qb, e == 0, vertical, field);
        end
        for (int line = 0; line < 16; line++) begin
          int pa;
          pa = e == 0 ? neighbor : addr;
          if (vertical) filter_one(0, 1, mx * 16 + 4 * e, my * 16 + line, 1, bs_edge[e][line/4], filter_qp(pa),
                                   filter_qp(addr), addr);
          else filter_one(0, 0, mx * 16 + line, my * 16 + 4 * e, 1, bs_edge[e][line/4], filter_qp(pa), filter_qp(addr),
                          addr);
        end
      end
      if (monochrome) continue;
      for (int c = 0; c < 2; c++) begin
        for (int e = 0; e < 2; e++) begin
          int pa;
          if (e == 0 && neighbor < 0) continue;
          pa = e == 0 ? neighbor : addr;
          for (int line = 0; line < 8; line++) begin
            int bs;
            bs = bs_edge[2*e][line/2];
            if (vertical) filter_one(c + 1, 1, mx * 8 + 4 * e, my * 8 + line, 1, bs,
                                     chroma_qp_of(addr, c, filter_qp(pa)), chroma_qp_of(addr, c, filter_qp(addr)), addr);
            else filter_one(c + 1, 0, mx * 8 + line, my * 8 + 4 * e, 1, bs, chroma_qp_of(addr, c, filter_qp(pa)),
                            chroma_qp_of(addr, c, filter_qp(addr)), addr);
          end
        end
      end
    end
  endtask

  // One macroblock of an MBAFF frame. A field macroblock filters the lines of
  // its parity, and every edge takes its p samples where they lie in the frame,
  // so an edge between pairs of different kinds meets a different p macroblock
  // on alternate lines.
  task automatic deblock_mbaff_mb(input int pair, input int bottom);
    int addr;
    int pair_x;
    int pair_y;
    int slice;
    bit q_field;
    int step;
    int luma_row0;
    int chroma_row0;
    int pair_a;
    int pair_b;
    int strength_v[4][4];
    addr = 2 * pair + bottom;
    pair_x = pair % width;
    pair_y = pair / width;
    slice = mb_slice[addr];
    if (slice_disable[slice] == 1) return;
    q_field = is_field_mb(addr);
    step = q_field ? 2 : 1;
    luma_row0 = q_field ? pair_y * 32 + bottom : (pair_y * 2 + bottom) * 16;
    chroma_row0 = q_field ? pair_y * 16 + bottom : (pair_y * 2 + bottom) * 8;

    // Left edge, one p macroblock per line, each of which decides whether its line is filtered
    pair_a = pair_x > 0 ? pair - 1 : -1;
    if (pair_a >= 0) begin
      bit a_field;
      bit mixed;
      int p_line[16];
      int bs_line[16];
      a_field = is_field_mb(2 * pair_a);
      mixed = a_field != q_field;
      for (int line = 0; line < 16; line++) begin
        int row;
        int p_bottom;
        int p_row;
        row = luma_row0 + step * line - pair_y * 32;
        p_bottom = a_field ? row % 2 : (row >= 16 ? 1 : 0);
        p_row = a_field ? row / 2 : row % 16;
        p_line[line] = 2 * pair_a + p_bottom;
        if (!edge_enabled(addr, p_line[line])) bs_line[line] = 0;
        else if (mixed) bs_line[line] = mixed_strength(p_line[line], blk_index(3, p_row / 4), addr, blk_index(0, line / 4), 1);
        else bs_line[line] = strength(p_line[line], blk_index(3, p_row / 4), addr, blk_index(0, line / 4), 1, 1, q_field);
        filter_one(0, 1, pair_x * 16, luma_row0 + step * line, 1, bs_line[line], filter_qp(p_line[line]),
                   filter_qp(addr), addr);
      end
      if (!monochrome) begin
        for (int c = 0; c < 2; c++) begin
          for (int line = 0; line < 8; line++) begin
            int luma_line;
            luma_line = mixed && !q_field ? 4 * (line / 2) + line % 2 : 2 * line;
            filter_one(c + 1, 1, pair_x * 8, chroma_row0 + step * line, 1, bs_line[luma_line],
                       chroma_qp_of(addr, c, filter_qp(p_line[luma_line])), chroma_qp_of(addr, c, filter_qp(addr)), addr);
          end
        end
      end
    end

    // Internal vertical edges
    for (int e = 1; e < 4; e++) begin
      for (int k = 0; k < 4; k++) strength_v[e][k] = 0;
      if (ctrls[addr].rec.transform_8x8 && e % 2 == 1) continue;
      for (int k = 0; k < 4; k++) strength_v[e][k] = strength(addr, blk_index(e - 1, k), addr, blk_index(e, k), 0, 1,
                                                              q_field);
      for (int line = 0; line < 16; line++)
        filter_one(0, 1, pair_x * 16 + 4 * e, luma_row0 + step * line, 1, strength_v[e][line/4], filter_qp(addr),
                   filter_qp(addr), addr);
      if (monochrome || e != 2) continue;
      for (int c = 0; c < 2; c++)
        for (int line = 0; line < 8; line++)
          filter_one(c + 1, 1, pair_x * 8 + 4, chroma_row0 + step * line, 1, strength_v[2][line/2],
                     chroma_qp_of(addr, c, filter_qp(addr)), chroma_qp_of(addr, c, filter_qp(addr)), addr);
    end

    // Top edge
    pair_b = pair_y > 0 ? pair - width : -1;
    if (!q_field && bottom == 0 && pair_b >= 0 && is_field_mb(2 * pair_b)) begin
      // A frame macroblock under a field pair filters its top edge once per field
      for (int parity = 0; parity < 2; parity++) begin
        int p;
        int bs[4];
        p = 2 * pair_b + parity;
        if (!edge_enabled(addr, p)) continue;
        for (int k = 0; k < 4; k++) bs[k] = mixed_strength(p, blk_index(k, 3), addr, blk_index(k, 0), 0);
        for (int column = 0; column < 16; column++)
          filter_one(0, 0, pair_x * 16 + column, luma_row0 + parity, 2, bs[column/4], filter_qp(p), filter_qp(addr),
                     addr);
        if (monochrome) continue;
        for (int c = 0; c < 2; c++)
          for (int column = 0; column < 8; column++)
            filter_one(c + 1, 0, pair_x * 8 + column, chroma_row0 + parity, 2, bs[column/2],
                       chroma_qp_of(addr, c, filter_qp(p)), chroma_qp_of(addr, c, filter_qp(addr)), addr);
      end
    end else begin
      int p;
      bit mixed;
      p = -1;
      mixed = 0;
      if (!q_field && bottom == 1) begin
        p = 2 * pair;
      end else if (pair_b >= 0) begin
        bit b_field;
        b_field = is_field_mb(2 * pair_b);
        p = 2 * pair_b + (q_field && bottom == 0 && b_field ? 0 : 1);
        mixed = b_field != q_field;
      end
      if (p >= 0 && edge_enabled(addr, p)) begin
        int bs[4];
        for (int k = 0; k < 4; k++)
          bs[k] = mixed ? mixed_strength(p, blk_index(k, 3), addr, blk_index(k, 0), 0) :
              strength(p, blk_index(k, 3), addr, blk_index(k, 0), 1, 0, q_field);
        for (int column = 0; column < 16; column++)
          filter_one(0, 0, pair_x * 16 + column, luma_row0, step, bs[column/4], filter_qp(p), filter_qp(addr), addr);
        if (!monochrome) begin
          for (int c = 0; c < 2; c++)
            for (int column = 0; column < 8; column++)
              filter_one(c + 1, 0, pair_x * 8 + column, chroma_row0, step, bs[column/2],
                         chroma_qp_of(addr, c, filter_qp(p)), chroma_qp_of(addr, c, filter_qp(addr)), addr);
        end
      end
    end

    // Internal horizontal edges
    for (int e = 1; e < 4; e++) begin
      int bs[4];
      if (ctrls[addr].rec.transform_8x8 && e % 2 == 1) continue;
      for (int k = 0; k < 4; k++) bs[k] = strength(addr, blk_index(k, e - 1), addr, blk_index(k, e), 0, 0, q_field);
      for (int column = 0; column < 16; column++)
        filter_one(0, 0, pair_x * 16 + column, luma_row0 + step * 4 * e, step, bs[column/4], filter_qp(addr),
                   filter_qp(addr), addr);
      if (monochrome || e != 2) continue;
      for (int c = 0; c < 2; c++)
        for (int column = 0; column < 8; column++)
          filter_one(c + 1, 0, pair_x * 8 + column, chroma_row0 + step * 4, step, bs[column/2],
                     chroma_qp_of(addr, c, filter_qp(addr)), chroma_qp_of(addr, c, filter_qp(addr)), addr);
    end
  endtask

  task automatic deblock_picture();
    if (mbaff) begin
      for (int pair = 0; pair < width * height / 2; pair++) begin
        deblock_mbaff_mb(pair, 0);
        deblock_mbaff_mb(pair, 1);
      end
    end else begin
      for (int addr = 0; addr < width * height; addr++) deblock_mb(addr);
    end
  endtask
