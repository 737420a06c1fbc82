// bsn_link_pkg: flit-level verification classes for bsn_link_if links.
// Function: packet transaction and its randomization knobs, a port adapter that reads and drives
// one link through a virtual interface, a transmitter driver with per-VC credit counters, a
// receiver that returns credits with a programmable delay, a monitor that rebuilds packets, a
// scoreboard, a per-hop checker with its multicast replication checker, and a route selection
// checker (with a congestion monitor model) fed by the flit monitor bound into every router,
// and a small environment base that ticks them once per clock.
// The agents are called once per rising clock edge through tick(): they sample the link values
// of the cycle before the edge and drive the next cycle's values with non-blocking assignments,
// so they behave as registers on the link.
// Latency: none. Handshakes: bsn_link_if (credits, no ready).
package bsn_link_pkg;
  import bsn_pkg::*;

  // Widest flit of any configuration; narrower links use the low bits.
  localparam int unsigned MAX_FLIT_W = 128;
  localparam int unsigned MAX_SIDE_W = MAX_FLIT_W / 8;

  // Testbench packet identity, carried in the head flit just above the routing fields (these
  // bits are opaque to the routers, so every router must pass them unchanged). A multicast head
  // carries it in its transaction fields other than tpar (MC_PKT_ID_W bits), below the
  // destination set: a router rewrites the set of every branch and corrects tpar for it.
  localparam int unsigned PKT_ID_LSB = ROUTE_HDR_W;
  localparam int unsigned PKT_ID_W = 32;
  localparam int unsigned MC_PKT_ID_W = TXN_HDR_W - 1;
  localparam int unsigned MC_TPAR_OFS = bsn_ras_pkg::TPAR_BIT - ROUTE_HDR_W;  // tpar in txn

  typedef logic [MAX_FLIT_W-1:0] flit_data_t;
  typedef logic [MAX_SIDE_W-1:0] flit_side_t;

  // One flit as seen on a link; cycle is the cycle in which it was on the link.
  typedef struct {
    flit_type_e ftype;
    vc_t        vc;
    flit_data_t data;
    flit_side_t side;
    longint     cycle;
  } link_flit_t;

  // Error count of the testbench classes, and the current cycle for messages.
  int unsigned tb_errors = 0;
  longint tb_cycle = 0;
  localparam int unsigned MAX_ERROR_PRINTS = 30;

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= MAX_ERROR_PRINTS) begin
      $display("[cycle %0d] ERROR %s", tb_cycle, msg);
    end else if (tb_errors == MAX_ERROR_PRINTS + 1) begin
      $display("[cycle %0d] ERROR ... further errors not printed", tb_cycle);
    end
  endfunction

  function automatic string port_name(int p);
    port_e e;
    e = port_e'(p);
    return e.name();
  endfunction

  function automatic route_hdr_t get_hdr(flit_data_t d);
    return route_hdr_t'(d[ROUTE_HDR_W-1:0]);
  endfunction

  // The head d with route field r and hpar regenerated for it (error-protection document,
  // header protection): a key of a head that does not depend on its route or its hpar.
  function automatic flit_data_t set_route(flit_data_t d, port_e r);
    route_hdr_t h;
    h                  = route_hdr_t'(d[ROUTE_HDR_W-1:0]);
    h.route            = r;
    h.hpar             = ^h[ROUTE_HDR_W-2:0];
    d[ROUTE_HDR_W-1:0] = h;
    return d;
  endfunction

  // A multicast head (multicast specification, multicast packet): the mcast bit and its type.
  function automatic bit is_mcast_head(flit_data_t d);
    mcast_route_hdr_t h;
    h = mcast_route_hdr_t'(d[ROUTE_HDR_W-1:0]);
    return h.mcast && (h.pkt_type == PKT_MCAST_INV);
  endfunction

  // Transaction fields of a multicast head that carry packet id id (tpar left zero), and back.
  function automatic logic [TXN_HDR_W-1:0] mc_id_txn(int unsigned id);
    logic        [TXN_HDR_W-1:0] t;
    int unsigned                 k;
    t = '0;
    k = 0;
    for (int unsigned b = 0; b < TXN_HDR_W; b++) begin
      if (b == MC_TPAR_OFS) continue;
      t[b] = id[k];
      k++;
    end
    return t;
  endfunction

  function automatic int unsigned mc_txn_id(logic [TXN_HDR_W-1:0] t);
    int unsigned id;
    int unsigned k;
    id = 0;
    k  = 0;
    for (int unsigned b = 0; b < TXN_HDR_W; b++) begin
      if (b == MC_TPAR_OFS) continue;
      id[k] = t[b];
      k++;
    end
    return id;
  endfunction

  function automatic int unsigned get_pkt_id(flit_data_t d);
    if (is_mcast_head(d)) return mc_txn_id(d[PKT_ID_LSB+:TXN_HDR_W]);
    return d[PKT_ID_LSB+:PKT_ID_W];
  endfunction

  function automatic flit_data_t mask_width(flit_data_t d, int unsigned w);
    return (w >= MAX_FLIT_W) ? d : (d & ((flit_data_t'(1) << w) - 1));
  endfunction

  function automatic flit_data_t rand_data(int unsigned w);
    flit_data_t d;
    d = {$urandom(), $urandom(), $urandom(), $urandom()};
    return mask_width(d, w);
  endfunction

  `include "bsn_link_pkt_cfg.svh"
  `include "bsn_link_pkt.svh"
  `include "bsn_link_listener.svh"
  `include "bsn_link_port_base.svh"
  `include "bsn_link_port.svh"
  `include "bsn_link_drv.svh"
  `include "bsn_link_rcv.svh"
  `include "bsn_link_mon.svh"
  `include "bsn_link_sb.svh"
  `include "bsn_link_mcast_chk.svh"
  `include "bsn_link_hop_chk.svh"
  `include "bsn_link_sel_chk.svh"
  `include "bsn_link_env.svh"

endpackage
