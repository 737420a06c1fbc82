// bsn_link_port_base: access to the signals of one link, independent of its flit width, so
// that the agents need no width parameter. get_* read the values of the cycle before the current
// clock edge; put_* drive the next cycle's values with non-blocking assignments; the fields
// other than valid are driven as given also when valid is low (they are don't-care there).
virtual class bsn_link_port_base;
  pure virtual function int unsigned flit_w();
  pure virtual function void get_flit(output bit valid, output link_flit_t f);
  pure virtual function void get_credit(output bit valid, output vc_t vc);
  pure virtual function void put_flit(bit valid, link_flit_t f);
  pure virtual function void put_credit(bit valid, vc_t vc);
endclass
