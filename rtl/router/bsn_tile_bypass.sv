// bsn_tile_bypass: node-bypass multiplexer of one tile, at the port of its bypass neighbour that
// faces the tile's router (the bypass port).
// Function: byp = 0 (router in service): the tile's NI links join its router's local port, and
// the link between the tile's router and the bypass neighbour passes unchanged. byp = 1 (the
// tile's router failed): the NI's flits enter the bypass neighbour's bypass port and its credits
// come from there; that port's output flits go to the NI and the NI's credits return to it; the
// failed router's local port and its link with the bypass neighbour are held idle (no flit, no
// credit in either direction).
// Latency: combinational (multiplexers only); the NI's output register, the router's output
// register and the link register stay the link stages, so a bypassed NI sees a local port's
// timing. byp changes only while the fabric is drained (no flit or credit in flight on the four
// links).
// Handshakes: credit-based, as bsn_link_if states; this unit adds none.
module bsn_tile_bypass (
    // Router of this tile bypassed (applied fault map bit; static while traffic flows)
    input logic          byp,
    // The tile's NI: its flits in (credits back), flits to it (its credits in)
          bsn_link_if.rx ni_in,
          bsn_link_if.tx ni_out,
    // The tile's router, local port: flits into it, flits out of it
          bsn_link_if.tx rtr_in,
          bsn_link_if.rx rtr_out,
    // Link from the tile's router to the bypass port: link register output, and the bypass
    // neighbour's input at that port
          bsn_link_if.rx lk_in,
          bsn_link_if.tx nb_in,
    // Link from the bypass port to the tile's router: the bypass neighbour's output at that
    // port, and the link register input
          bsn_link_if.rx nb_out,
          bsn_link_if.tx lk_out
);

  // Flits into the tile's router: the NI's, none while bypassed.
  assign rtr_in.valid      = ni_in.valid && !byp;
  assign rtr_in.ftype      = ni_in.ftype;
  assign rtr_in.vc         = ni_in.vc;
  assign rtr_in.data       = ni_in.data;
  assign rtr_in.side       = ni_in.side;
  assign rtr_in.dpar       = ni_in.dpar;
  assign rtr_in.poison     = ni_in.poison;

  // Flits into the bypass port: the link register's, or the NI's while bypassed.
  assign nb_in.valid       = byp ? ni_in.valid : lk_in.valid;
  assign nb_in.ftype       = byp ? ni_in.ftype : lk_in.ftype;
  assign nb_in.vc          = byp ? ni_in.vc : lk_in.vc;
  assign nb_in.data        = byp ? ni_in.data : lk_in.data;
  assign nb_in.side        = byp ? ni_in.side : lk_in.side;
  assign nb_in.dpar        = byp ? ni_in.dpar : lk_in.dpar;
  assign nb_in.poison      = byp ? ni_in.poison : lk_in.poison;

  // Credits to the NI: from the port its flits enter.
  assign ni_in.crd_valid   = byp ? nb_in.crd_valid : rtr_in.crd_valid;
  assign ni_in.crd_vc      = byp ? nb_in.crd_vc : rtr_in.crd_vc;
  // Credits toward the tile's router output: none while bypassed.
  assign lk_in.crd_valid   = nb_in.crd_valid && !byp;
  assign lk_in.crd_vc      = nb_in.crd_vc;

  // Flits to the NI: the tile's router's, or the bypass port's while bypassed.
  assign ni_out.valid      = byp ? nb_out.valid : rtr_out.valid;
  assign ni_out.ftype      = byp ? nb_out.ftype : rtr_out.ftype;
  assign ni_out.vc         = byp ? nb_out.vc : rtr_out.vc;
  assign ni_out.data       = byp ? nb_out.data : rtr_out.data;
  assign ni_out.side       = byp ? nb_out.side : rtr_out.side;
  assign ni_out.dpar       = byp ? nb_out.dpar : rtr_out.dpar;
  assign ni_out.poison     = byp ? nb_out.poison : rtr_out.poison;

  // Flits toward the tile's router from the bypass port: none while bypassed.
  assign lk_out.valid      = nb_out.valid && !byp;
  assign lk_out.ftype      = nb_out.ftype;
  assign lk_out.vc         = nb_out.vc;
  assign lk_out.data       = nb_out.data;
  assign lk_out.side       = nb_out.side;
  assign lk_out.dpar       = nb_out.dpar;
  assign lk_out.poison     = nb_out.poison;

  // Credits into the bypass port's output: the NI's while bypassed, else the link's.
  assign nb_out.crd_valid  = byp ? ni_out.crd_valid : lk_out.crd_valid;
  assign nb_out.crd_vc     = byp ? ni_out.crd_vc : lk_out.crd_vc;
  // Credits into the tile's router's local output: none while bypassed.
  assign rtr_out.crd_valid = ni_out.crd_valid && !byp;
  assign rtr_out.crd_vc    = ni_out.crd_vc;

endmodule
