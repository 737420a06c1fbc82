// bsn_regblock_tb_cfg: parameters of the unit under test, clock settings and the bounds that
// the tests apply.
// The bounds come from the handshake bundle synchronizer's specification (SYNC_STAGES = 2: the
// word arrives SYNC_STAGES + 1 destination edges after the source handshake, plus one edge of
// sampling uncertainty; the source is ready again 4 * SYNC_STAGES + 3 edges later) with a
// register stage on each side and one transfer possibly in flight; each bound is a number of
// apb_clk periods plus a number of noc_clk periods.
// Plusargs: +noc_period_ps=<n>, +apb_period_ps=<n>, +regs_tsv=<file>, +max_idle=<n>.
class bsn_regblock_tb_cfg;
  // unit parameters
  int unsigned num_ini;
  int unsigned num_tgt;
  int unsigned mesh_x;
  int unsigned mesh_y;
  int unsigned flit_w;
  int unsigned config_id;
  logic [15:0] inv_node_mask;  // multicast: nodes with an invalidation port
  // clocks: apb_clk 100 MHz, noc_clk 625 MHz; noc edges offset so that edges rarely coincide
  int unsigned apb_half_ps = 5000;
  int unsigned noc_half_ps = 800;
  int unsigned noc_offset_ps = 330;
  // register description, read at time zero (relative to the directory the simulation runs in)
  string regs_tsv = "sw/bsn_regs.tsv";
  // APB idle gap between transfers: zero with idle_zero_pct percent, else 1..max_idle cycles
  int unsigned max_idle = 4;
  int unsigned idle_zero_pct = 40;
  // reset length in cycles of each clock
  int unsigned reset_cycles = 8;
  // bounds: (apb_clk periods, noc_clk periods)
  int unsigned settle_apb = 40;  // every crossing has delivered its latest word
  int unsigned settle_noc = 40;
  int unsigned err_lat_apb = 16;  // isolated event to ERR_STATUS.VALID read back
  int unsigned err_lat_noc = 16;
  int unsigned cap_lat_apb = 12;  // isolated TGT_LO_CAP write to tgt_lo_cap
  int unsigned cap_lat_noc = 12;
  int unsigned cap_b2b_apb = 20;  // last of back-to-back writes to tgt_lo_cap
  int unsigned cap_b2b_noc = 20;
  int unsigned clr_wait_apb = 16;  // wait states of a log clear: two four-phase handshakes
  int unsigned clr_wait_noc = 16;

  function new(int unsigned num_ini, int unsigned num_tgt, int unsigned mesh_x, int unsigned mesh_y,
               int unsigned flit_w, int unsigned config_id);
    this.num_ini   = num_ini;
    this.num_tgt   = num_tgt;
    this.mesh_x    = mesh_x;
    this.mesh_y    = mesh_y;
    this.flit_w    = flit_w;
    this.config_id = config_id;
  endfunction

  function void apply_plusargs();
    int unsigned v;
    string       s;
    if ($value$plusargs("noc_period_ps=%d", v)) noc_half_ps = v / 2;
    if ($value$plusargs("apb_period_ps=%d", v)) apb_half_ps = v / 2;
    if ($value$plusargs("max_idle=%d", v)) max_idle = v;
    if ($value$plusargs("regs_tsv=%s", s)) regs_tsv = s;
  endfunction

  function longint apb_period();
    return 2 * longint'(apb_half_ps);
  endfunction

  function longint noc_period();
    return 2 * longint'(noc_half_ps);
  endfunction

  function longint bound_ps(int unsigned n_apb, int unsigned n_noc);
    return n_apb * apb_period() + n_noc * noc_period();
  endfunction

  function string clocks_str();
    return $sformatf("apb_clk %0d ps, noc_clk %0d ps", apb_period(), noc_period());
  endfunction
endclass
