// bsn_rob_tb_pkt: one response packet of the network model: a read response carrying beats
// beat_ofs .. beat_ofs + nbeats - 1 of its slot, or the one-flit write response.
class bsn_rob_tb_pkt;
  bsn_rob_tb_part part;
  int unsigned beat_ofs;
  int unsigned nbeats;  // data flits (0 for a write response)
  longint rel_cycle;  // earliest cycle of its head flit on net_in
  int unsigned seq;  // creation order, for the in-order mode
  longint head_cycle = -1;  // cycle of its head flit on net_in
  longint tail_cycle = -1;
  bit [1:0] wresp;  // code of a write response packet

  function new(bsn_rob_tb_part part, int unsigned beat_ofs, int unsigned nbeats, longint rel_cycle,
               int unsigned seq);
    this.part      = part;
    this.beat_ofs  = beat_ofs;
    this.nbeats    = nbeats;
    this.rel_cycle = rel_cycle;
    this.seq       = seq;
  endfunction

  function int unsigned num_flits();
    return nbeats + 1;
  endfunction
endclass
