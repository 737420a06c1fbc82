// bsn_apb_seq: base of the APB4 sequences: body() runs transfers on one APB agent and counts
// the mismatches it finds (reported through bsn_tb_log).
virtual class bsn_apb_seq;
  string        name;
  bsn_apb_agent agent;
  int unsigned  mismatches;

  function new(string name, bsn_apb_agent agent);
    this.name  = name;
    this.agent = agent;
  endfunction

  pure virtual task body();

  function void mismatch(string msg);
    mismatches++;
    bsn_tb_log::error(name, msg);
  endfunction
endclass
