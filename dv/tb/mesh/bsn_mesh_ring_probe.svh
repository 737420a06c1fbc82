// bsn_mesh_ring_probe: probe of the two cycles of channel dependencies of the adaptive VC around
// the 2 x 2 square of routers with lower-left corner (x, y): clockwise E of (x,y), N of
// (x+1,y), W of (x+1,y+1), S of (x,y+1), and the reverse cycle. It reads, from the per-hop
// checker, the occupancy of VC 3 of each link (flits sent whose credit has not returned) and the
// flits sent per VC. sample() is called once per cycle: it counts the cycles in which one cycle
// of links is full on VC 3 (every link at VC_DEPTH at the same time), and the flits that moved
// on those links per VC during such cycles.
class bsn_mesh_ring_probe;
  int unsigned     x;
  int unsigned     y;
  int unsigned     vc_depth;
  int              lx         [2] [      4];
  int              ly         [2] [      4];
  port_e           lp         [2] [      4];
  longint unsigned full_cycles[2];
  longint          first_full                          = -1;
  longint unsigned moved_full [2] [NUM_VCS];
  longint unsigned last       [2] [      4] [NUM_VCS];
  bit              was_full   [2];

  function new(int unsigned x, int unsigned y, int unsigned vc_depth);
    this.x        = x;
    this.y        = y;
    this.vc_depth = vc_depth;
    // Clockwise and counter-clockwise cycles.
    lx[0]         = '{x, x + 1, x + 1, x};
    ly[0]         = '{y, y, y + 1, y + 1};
    lp[0]         = '{PORT_E, PORT_N, PORT_W, PORT_S};
    lx[1]         = '{x, x, x + 1, x + 1};
    ly[1]         = '{y, y + 1, y + 1, y};
    lp[1]         = '{PORT_N, PORT_E, PORT_S, PORT_W};
  endfunction

  function bit full(int c);
    bsn_link_hop_chk h;
    h = bsn_link_hop_chk::get();
    for (int l = 0; l < 4; l++) begin
      if (h.occupancy(lx[c][l], ly[c][l], lp[c][l], VC_RSP_ADAPTIVE) < vc_depth) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void sample (longint cycle);
    bsn_link_hop_chk h;
    h = bsn_link_hop_chk::get();
    for (int c = 0; c < 2; c++) begin
      bit f;
      f = full(c);
      for (int l = 0; l < 4; l++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          longint unsigned n;
          n = h.flits_on(lx[c][l], ly[c][l], lp[c][l], vc_t'(v));
          // Flits of the cycles in which the links were full, from full to full.
          if (was_full[c] && f) moved_full[c][v] += n - last[c][l][v];
          last[c][l][v] = n;
        end
      end
      if (f) begin
        full_cycles[c]++;
        if (first_full < 0) first_full = cycle;
      end
      was_full[c] = f;
    end
  endfunction

  function bit any_full();
    return full(0) || full(1);
  endfunction

  function string sprint();
    return $sformatf(
        "square (%0d,%0d): VC 3 cycle full for %0d (clockwise) and %0d (reverse) %s %0d %0d",
        x,
        y,
        full_cycles[0],
        full_cycles[1],
        "cycles; flits moved while full on VC 2 / VC 3:",
        moved_full[0][VC_RSP_ESCAPE] + moved_full[1][VC_RSP_ESCAPE],
        moved_full[0][VC_RSP_ADAPTIVE] + moved_full[1][VC_RSP_ADAPTIVE]
    );
  endfunction
endclass
