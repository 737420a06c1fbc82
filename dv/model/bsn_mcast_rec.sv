// bsn_mcast_rec: one admitted multicast write in the reference model.
// Function: the initiator transaction, its group and destination nodes, and per destination the
// bytes its invalidation port must receive (address and strobed data as the initiator wrote
// them), the copies seen (address phases) and the response that destination will give.
// Latency and handshakes: none (a record).
class bsn_mcast_rec;
  bsn_axi_txn txn;
  int unsigned group;
  int unsigned dests[$];  // destination nodes, ascending
  bit [7:0] exp_bytes[bit [47:0]];  // key {destination node, byte address}
  int unsigned left[int unsigned];  // bytes still expected per destination node
  int unsigned copies[int unsigned];  // address phases seen per destination node
  bit [1:0] dest_resp[int unsigned];  // BRESP each destination gives

  function bit has_dest(int unsigned node);
    return copies.exists(node);
  endfunction

  static function bit [47:0] key(int unsigned node, tb_addr_t a);
    return {8'(node), 40'(a)};
  endfunction
endclass
