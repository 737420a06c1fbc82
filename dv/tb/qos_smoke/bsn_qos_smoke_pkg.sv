// Package of the QoS regulator bring-up test: the test knobs, the error count, the request size
// rule (written from the AMBA AXI specification: (AxLEN + 1) << AxSIZE bytes) and the classes:
// up-side manager, dn-side subordinate, configuration-port driver, monitor, environment.
package bsn_qos_smoke_pkg;
  import bsn_qos_pkg::*;

  localparam int unsigned DATA_W = 128;
  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned BEAT_SIZE = 4;  // log2 of 16 bytes

  // Errors found by any part of the test bench.
  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endfunction

  function automatic int unsigned req_bytes(int unsigned len, int unsigned size);
    return (len + 1) << size;
  endfunction

  typedef virtual bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) axi_vif_t;
  typedef virtual bsn_qos_smoke_clk_if clk_vif_t;
  typedef virtual bsn_qos_cfg_if cfg_vif_t;

  `include "bsn_qos_smoke_mgr.svh"
  `include "bsn_qos_smoke_sub.svh"
  `include "bsn_qos_smoke_cfg.svh"
  `include "bsn_qos_smoke_mon.svh"
  `include "bsn_qos_smoke_env.svh"

endpackage
