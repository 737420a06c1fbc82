// bsn_link_listener: receiver of agent events. Drivers call on_inject when a head flit leaves,
// monitors call on_flit for every flit and on_packet when a tail completes a packet. The link
// argument is the index that the environment gave the agent. Default methods do nothing.
virtual class bsn_link_listener;
  virtual function void on_inject(int link, bsn_link_pkt p);
  endfunction

  virtual function void on_flit(int link, link_flit_t f);
  endfunction

  virtual function void on_packet(int link, bsn_link_pkt p);
  endfunction
endclass
