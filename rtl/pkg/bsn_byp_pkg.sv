// bsn_byp_pkg: node bypass definitions shared by the mesh, the routers, the NIs and the register
// block: the applied fault configuration, the circle-topology bypass neighbour, the fault-aware
// route function R(C, D, M) for a map of at most one failed router, and the NI's first-hop route.
// Latency: none (definitions only). Handshakes: none.
// The route function has no packet state (a function of router, destination and map), so the
// routers compute it as a lookahead from the neighbour's coordinates in the buffer-write cycle.
package bsn_byp_pkg;
  import bsn_pkg::*;

  // The applied fault configuration type (byp_cfg_t) is in bsn_pkg, beside the coordinates,
  // so that every unit's port list can name it.

  localparam int unsigned FAULT_CFG_W = $bits(byp_cfg_t);

  // Opposite direction of a mesh port (PORT_L maps to itself).
  function automatic port_e port_opposite(port_e p);
    case (p)
      PORT_N:  return PORT_S;
      PORT_E:  return PORT_W;
      PORT_S:  return PORT_N;
      PORT_W:  return PORT_E;
      default: return PORT_L;
    endcase
  endfunction

  // Circle-topology bypass neighbour of node n (x = n % mesh_x, y = n / mesh_x): the direction
  // from the node to it. Concentric rings, each counter-clockwise (east along a ring's bottom
  // row, north up its east column, west along its top row, south down its west column), so every
  // router is the bypass neighbour of exactly one tile. PORT_L where a ring is a single node
  // (odd square meshes): the configuration check refuses it.
  function automatic port_e circle_byp_dir(int unsigned mesh_x, int unsigned mesh_y,
                                           int unsigned n);
    int unsigned x;
    int unsigned y;
    int unsigned r;
    int unsigned x0;
    int unsigned y0;
    int unsigned x1;
    int unsigned y1;
    x = n % mesh_x;
    y = n / mesh_x;
    // Ring index: distance to the nearest mesh edge.
    r = x;
    if (y < r) r = y;
    if (mesh_x - 1 - x < r) r = mesh_x - 1 - x;
    if (mesh_y - 1 - y < r) r = mesh_y - 1 - y;
    x0 = r;
    y0 = r;
    x1 = mesh_x - 1 - r;
    y1 = mesh_y - 1 - r;
    if ((x0 == x1) && (y0 == y1)) return PORT_L;
    if ((y == y0) && (x < x1)) return PORT_E;
    if ((x == x1) && (y < y1)) return PORT_N;
    if ((y == y1) && (x > x0)) return PORT_W;
    return PORT_S;
  endfunction

  // Bypass-neighbour column of a mesh, index = node id (entries past the mesh unused).
  localparam int unsigned BYP_TABLE_N = 2 ** NODE_W;
  typedef port_e [BYP_TABLE_N-1:0] byp_table_t;

  // The circle topology as a table (the default of a mesh built on its own).
  function automatic byp_table_t circle_byp_table(int unsigned mesh_x, int unsigned mesh_y);
    byp_table_t t;
    t = '0;
    for (int unsigned n = 0; n < mesh_x * mesh_y; n++) begin
      t[n] = circle_byp_dir(mesh_x, mesh_y, n);
    end
    return t;
  endfunction

  // Number of errors of a bypass-neighbour table: a direction that is not a mesh port or leaves
  // the mesh, or a router named by two tiles (it would serve three NIs with both failed).
  function automatic int unsigned byp_table_errors(int unsigned mesh_x, int unsigned mesh_y,
                                                   byp_table_t t);
    int unsigned errors;
    int unsigned x;
    int unsigned y;
    int unsigned nb     [BYP_TABLE_N];
    errors = 0;
    for (int unsigned n = 0; n < mesh_x * mesh_y; n++) begin
      x     = n % mesh_x;
      y     = n / mesh_x;
      nb[n] = n;
      case (t[n])
        PORT_N:  if (y + 1 < mesh_y) nb[n] = n + mesh_x;
        PORT_E:  if (x + 1 < mesh_x) nb[n] = n + 1;
        PORT_S:  if (y > 0) nb[n] = n - mesh_x;
        PORT_W:  if (x > 0) nb[n] = n - 1;
        default: nb[n] = n;
      endcase
      if (nb[n] == n) errors++;
      for (int unsigned m = 0; m < n; m++) begin
        if ((nb[m] == nb[n]) && (nb[n] != n)) errors++;
      end
    end
    return errors;
  endfunction

  // b strictly between a and c (either order).
  function automatic logic coord_between(coord_t a, coord_t b, coord_t c);
    return ((a < b) && (b < c)) || ((c < b) && (b < a));
  endfunction

  // Route R(C, D, M) at router (cx, cy) toward destination node (dx, dy) under an applied map
  // with one failed router (f.on = 1; XY with f.on = 0), as the router document states it:
  // destination replacement (a failed destination is reached at its bypass neighbour, on port
  // bp), XY with the detour rules 4a (column crosser one column short), 4b (step off the failed
  // router's row) and 5 (column aside at a first router in the failed router's column). Called
  // with the failed router's own coordinates (the hop after bp toward the bypassed NI) it
  // returns PORT_L, the route field a local delivery carries.
  function automatic port_e fault_route(coord_t cx, coord_t cy, coord_t dx, coord_t dy,
                                        byp_cfg_t f);
    logic   to_failed;
    coord_t ex;
    coord_t ey;
    coord_t nx;
    to_failed = (dx == f.fx) && (dy == f.fy);
    ex        = to_failed ? f.bx : dx;
    ey        = to_failed ? f.by : dy;
    nx        = (ex > cx) ? cx + coord_t'(1) : cx - coord_t'(1);
    if (!f.on) return xy_route(cx, cy, dx, dy);
    if ((cx == f.fx) && (cy == f.fy)) return PORT_L;
    if ((cx == ex) && (cy == ey)) return to_failed ? f.bp : PORT_L;
    if (ex != cx) begin
      // X phase.
      if ((nx == f.fx) && (ex == f.fx) && ((cy == f.fy) || coord_between(cy, f.fy, ey))) begin
        return (ey > cy) ? PORT_N : PORT_S;
      end
      if ((nx == f.fx) && (cy == f.fy)) begin
        if (ey > f.fy) return PORT_N;
        if (ey < f.fy) return PORT_S;
        return f.side_n ? PORT_N : PORT_S;
      end
      return (ex > cx) ? PORT_E : PORT_W;
    end
    // Y phase.
    if ((cx == f.fx) && coord_between(cy, f.fy, ey)) return f.side_e ? PORT_E : PORT_W;
    return (ey > cy) ? PORT_N : PORT_S;
  endfunction

  // Route field of a head that an NI at tile (nx, ny) sends to (dx, dy): the route at its first
  // router (its own, or the bypass neighbour's when its router is the failed one).
  function automatic port_e first_hop_route(coord_t nx, coord_t ny, coord_t dx, coord_t dy,
                                            byp_cfg_t f);
    logic byp;
    byp = f.on && (nx == f.fx) && (ny == f.fy);
    return fault_route(byp ? f.bx : nx, byp ? f.by : ny, dx, dy, f);
  endfunction

endpackage
