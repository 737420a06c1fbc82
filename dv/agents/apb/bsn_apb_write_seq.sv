// bsn_apb_write_seq: writes a list of (address, data, strobes) and expects no PSLVERR.
class bsn_apb_write_seq extends bsn_apb_seq;
  bit [11:0] addrs[$];
  bit [31:0] datas[$];
  bit [ 3:0] strbs[$];

  function new(string name, bsn_apb_agent agent);
    super.new(name, agent);
  endfunction

  function void add(bit [11:0] a, bit [31:0] d, bit [3:0] s = 4'hf);
    addrs.push_back(a);
    datas.push_back(d);
    strbs.push_back(s);
  endfunction

  virtual task body();
    bit err;
    foreach (addrs[i]) begin
      agent.write(addrs[i], datas[i], err, strbs[i]);
      if (err) mismatch($sformatf("PSLVERR on the write of %03h", addrs[i]));
    end
  endtask
endclass
