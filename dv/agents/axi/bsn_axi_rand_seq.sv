// bsn_axi_rand_seq: constrained-random reads and writes inside a fixed address window.
// Function: num_txns transactions, each one randomize() of the generator proto, placed in a
// random 4 KB page of [base, base + pages * 4 KB), sent with random gaps. For a bench without a
// reference model of its own addresses (a unit bench); the top-level environment uses its
// model-aware traffic sequence instead.
class bsn_axi_rand_seq extends bsn_axi_seq;
  int unsigned num_txns = 10;
  int unsigned write_pct = 50;
  int unsigned gap_max = 4;
  tb_addr_t    base = '0;
  int unsigned pages = 1;
  bsn_axi_txn  proto;  // knob values for every transaction
  bsn_axi_txn  sent[$];

  function new(string name, bsn_axi_mgr_agent agent);
    super.new(name, agent);
    proto = new();
  endfunction

  // One randomize() of the generator proto, returned as a new transaction.
  function bsn_axi_txn make();
    proto.dir = ($urandom_range(99) < write_pct) ? AXI_WR : AXI_RD;
    if (!proto.randomize()) bsn_tb_log::error(name, "randomize() failed");
    return proto.clone();
  endfunction

  virtual task body();
    for (int unsigned k = 0; k < num_txns; k++) begin
      bsn_axi_txn t = make();
      t.addr = base + tb_addr_t'($urandom_range(pages - 1)) * 4096 + tb_addr_t'(t.page_ofs);
      agent.send(t);
      sent.push_back(t);
      wait_cycles($urandom_range(gap_max));
    end
  endtask
endclass
