// bsn_top_cov_base: the sampling interface of the top-level functional coverage.
// Function: the scoreboard and the monitors call these; bsn_top_cov implements them with
// covergroups sized by the configuration (covergroup bins need constants, so the harness, which
// knows the configuration, creates the parameterized class). Coverage is read from the
// simulator's coverage data file, not from get_coverage().
virtual class bsn_top_cov_base;
  // A request accepted at an initiator port; depth = outstanding transactions of its ID and
  // direction including itself.
  pure virtual function void sample_issue(bsn_axi_txn t, int unsigned depth);
  // A transaction completed at its initiator with response resp.
  pure virtual function void sample_done(bsn_axi_txn t, bit [1:0] resp);
  // A VALID that waited cycles cycles for READY.
  pure virtual function void sample_stall(bit tgt_side, int unsigned ch, int unsigned cycles);
  // A packet seen on a network-interface link.
  pure virtual function void sample_flit(bit is_tgt, bit is_out, int unsigned pkt_type,
                                         int unsigned vc, int unsigned flits);
  // A granule of an R beat at an initiator port (tgt_side 0) or of a W beat at a target port
  // (tgt_side 1) whose poison the model checked.
  virtual function void sample_poison(bit tgt_side, int unsigned port, int unsigned gran,
                                      bit poisoned);
  endfunction
  // Multicast: the last branch of a packet left router node on the port set ports.
  virtual function void sample_mcast_branch(int unsigned node, logic [4:0] ports);
  endfunction
  // Multicast: a copy delivered toward invalidation port inv (unicast: of an unrolled write).
  virtual function void sample_mcast_copy(int unsigned inv, bit unicast);
  endfunction
  // Multicast: the B of a delivered multicast write to a set of size destinations.
  virtual function void sample_mcast_set(int unsigned size, bit unrolled, bit [1:0] resp);
  endfunction
endclass
