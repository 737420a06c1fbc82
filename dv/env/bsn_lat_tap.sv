// bsn_lat_tap: link listener that hands the head flits of one network-interface flit monitor to
// a bsn_lat_trace, with the identity of that link (target or initiator NI, in or out).
// Function: forwards each head flit (head or head-tail) with the simulation time of the clock
// edge that sampled it. Latency: none (called from the flit monitor's sample).
class bsn_lat_tap extends bsn_link_pkg::bsn_link_listener;
  bsn_lat_trace trace;
  bit           is_tgt;
  bit           is_out;

  function new(bsn_lat_trace trace, bit is_tgt, bit is_out);
    this.trace  = trace;
    this.is_tgt = is_tgt;
    this.is_out = is_out;
  endfunction

  virtual function void on_flit(int link, bsn_link_pkg::link_flit_t f);
    if (bsn_pkg::flit_is_head(f.ftype)) trace.on_head(is_tgt, is_out, f.data);
  endfunction
endclass
