// bsn_qos_cfg_if: settings, commit, counter clear and status between the register block and one
// QoS regulator. Every signal is in the apb_clk domain; the regulator carries the setting set
// and the clear to its agent domain, and the status snapshots back, through bsn_hs_sync.
// Function: the register block holds the shadow set (cfg) stable from a commit request until
// the regulator takes it (commit_valid && commit_ready); likewise a counter clear. The
// regulator delivers status snapshots (snap_valid pulses with snap) as often as the crossing
// allows; the register block keeps the latest. A commit is applied in the agent domain at a
// quiet point: snap.commit_epoch counts the applied sets, so the register block shows a commit
// pending while the commits it handed over differ from the applied count.
// Handshakes: commit_valid and clear_valid stay high until their ready; cfg stays stable while
// commit_valid is high. Latency: none (interface only).
interface bsn_qos_cfg_if;
  import bsn_qos_pkg::*;

  qos_cfg_t  cfg;  // shadow setting set
  logic      commit_valid;  // hand the shadow set to the regulator
  logic      commit_ready;  // regulator takes it (this cycle, with commit_valid)
  logic      clear_valid;  // clear the regulator's counters and saturation flags
  logic      clear_ready;
  logic      snap_valid;  // one-cycle pulse: snap holds a new snapshot
  qos_snap_t snap;

  // Register block side.
  modport regs(
      output cfg,
      output commit_valid,
      input commit_ready,
      output clear_valid,
      input clear_ready,
      input snap_valid,
      input snap
  );

  // Regulator side.
  modport reg_side(
      input cfg,
      input commit_valid,
      output commit_ready,
      input clear_valid,
      output clear_ready,
      output snap_valid,
      output snap
  );

  // Passive monitor.
  modport mon(
      input cfg,
      input commit_valid,
      input commit_ready,
      input clear_valid,
      input clear_ready,
      input snap_valid,
      input snap
  );
endinterface
