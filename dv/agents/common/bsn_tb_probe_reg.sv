// bsn_tb_probe_reg: the list of flit-link probes that bound probe modules register at time zero.
// Function: every bsn_tb_ni_link_probe instance appends its bsn_tb_flit_if here from an initial
// block; the environment creates one flit monitor per entry after time zero. No entry exists
// when the design has no network interfaces (a stand-in top).
class bsn_tb_probe_reg;
  static virtual bsn_tb_flit_if vifs[$];

  static function void add(virtual bsn_tb_flit_if vif);
    vifs.push_back(vif);
  endfunction
endclass
