// bsn_link_mon: passive monitor of one link. Function: samples every flit, rebuilds packets per
// VC from head to tail (flits of different VCs may interleave), reports each flit (on_flit) and
// each complete packet (on_packet, a bsn_link_pkt with the received flits and arrival stamps)
// to its listeners, and counts flits and packets (window counters can be cleared for
// throughput measurements). A body or tail flit without an open packet, or a head flit while
// one is open, is a framing error. Reset drops partly received packets.
class bsn_link_mon;
  string             name;
  int                link_id;
  bsn_link_port_base port;
  bsn_link_listener  listeners      [      $];

  link_flit_t        open_flits     [NUM_VCS] [$];
  bit                pkt_open       [NUM_VCS];

  longint unsigned   flits;
  longint unsigned   pkts;
  longint unsigned   win_flits;
  longint            last_flit_cycle               = -1;

  function new(string name, int link_id, bsn_link_port_base port);
    this.name    = name;
    this.link_id = link_id;
    this.port    = port;
  endfunction

  function void flush();
    for (int v = 0; v < NUM_VCS; v++) begin
      open_flits[v].delete();
      pkt_open[v] = 1'b0;
    end
  endfunction

  function void tick(bit rst, longint cycle);
    bit          valid;
    link_flit_t  f;
    bsn_link_pkt p;

    if (rst) begin
      flush();
      return;
    end
    port.get_flit(valid, f);
    if (!valid) return;
    flits++;
    win_flits++;
    last_flit_cycle = f.cycle;
    foreach (listeners[i]) listeners[i].on_flit(link_id, f);
    if (flit_is_head(f.ftype)) begin
      if (pkt_open[f.vc]) begin
        tb_error($sformatf("%s: head flit on VC %0d while a packet is open", name, f.vc));
      end
      open_flits[f.vc].delete();
      pkt_open[f.vc] = 1'b1;
    end else if (!pkt_open[f.vc]) begin
      tb_error($sformatf("%s: %s flit on VC %0d without an open packet", name, f.ftype.name(), f.vc
               ));
      return;
    end
    open_flits[f.vc].push_back(f);
    if (flit_is_tail(f.ftype)) begin
      p = bsn_link_pkt::from_flits(open_flits[f.vc], port.flit_w(), link_id);
      open_flits[f.vc].delete();
      pkt_open[f.vc] = 1'b0;
      pkts++;
      foreach (listeners[i]) listeners[i].on_packet(link_id, p);
    end
  endfunction
endclass
