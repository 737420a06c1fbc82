// bsn_apb_slverr_seq: reads and writes addresses that must answer PSLVERR (unmapped offsets).
class bsn_apb_slverr_seq extends bsn_apb_seq;
  bit [11:0] addrs[$];

  function new(string name, bsn_apb_agent agent);
    super.new(name, agent);
  endfunction

  virtual task body();
    bit [31:0] d;
    bit        err;
    foreach (addrs[i]) begin
      agent.read(addrs[i], d, err);
      if (!err) mismatch($sformatf("no PSLVERR on the read of unmapped %03h", addrs[i]));
      agent.write(addrs[i], $urandom(), err);
      if (!err) mismatch($sformatf("no PSLVERR on the write of unmapped %03h", addrs[i]));
    end
  endtask
endclass
