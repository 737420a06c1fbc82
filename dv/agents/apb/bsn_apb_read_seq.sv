// bsn_apb_read_seq: reads a list of addresses and compares each under a mask with its expected
// value (mask 0: value not checked), expecting no PSLVERR.
class bsn_apb_read_seq extends bsn_apb_seq;
  bit [11:0] addrs[$];
  bit [31:0] exps [$];
  bit [31:0] masks[$];
  bit [31:0] got  [$];

  function new(string name, bsn_apb_agent agent);
    super.new(name, agent);
  endfunction

  function void add(bit [11:0] a, bit [31:0] exp_val = '0, bit [31:0] mask = '0);
    addrs.push_back(a);
    exps.push_back(exp_val);
    masks.push_back(mask);
  endfunction

  virtual task body();
    bit [31:0] d;
    bit        err;
    foreach (addrs[i]) begin
      agent.read(addrs[i], d, err);
      got.push_back(d);
      if (err) mismatch($sformatf("PSLVERR on the read of %03h", addrs[i]));
      if (((d ^ exps[i]) & masks[i]) != 0)
        mismatch($sformatf(
                 "read %03h: %08h, expected %08h under mask %08h", addrs[i], d, exps[i], masks[i]));
    end
  endtask
endclass
