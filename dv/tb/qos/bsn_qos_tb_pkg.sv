// bsn_qos_tb_pkg: classes of the QoS regulator unit testbench (bsn_qos_regulator), written from
// the regulator specification, bsn_qos_pkg and bsn_qos_cfg_if, never from the RTL.
// Function: an AXI4 manager on up, a subordinate with random backpressure on dn, a driver of the
// configuration interface (commits, clears, snapshots), AXI handshake checkers on both sides,
// the reference model with its scoreboard, the environment and the tests.
// Drivers and monitors run on clock edges: they sample the values of the cycle before the edge
// and drive the next cycle's values with non-blocking assignments.
// Latency: none. Handshakes: AXI4 on both ports, commit/clear valid-ready and snapshot pulses.
package bsn_qos_tb_pkg;
  import bsn_qos_pkg::*;

  localparam int unsigned DATA_W_MAX = 128;
  localparam int unsigned STRB_W_MAX = DATA_W_MAX / 8;
  localparam int unsigned ID_W_MAX = 8;
  localparam longint CNT_MAX = 64'hffff_ffff;

  typedef virtual bsn_axi_if #(
      .ADDR_W(40),
      .DATA_W(DATA_W_MAX),
      .ID_W  (ID_W_MAX)
  ) qos_axi_vif_t;
  typedef virtual bsn_qos_cfg_if qos_cfg_vif_t;

  typedef enum int {
    CH_AW        = 0,
    CH_W         = 1,
    CH_B         = 2,
    CH_AR        = 3,
    CH_R         = 4,
    AXI_CHAN_NUM = 5
  } axi_chan_e;

  // Address-channel fields of one request.
  typedef struct packed {
    bit [ID_W_MAX-1:0] id;
    bit [39:0]         addr;
    bit [7:0]          len;
    bit [2:0]          size;
    bit [1:0]          burst;
    bit                lock;
    bit [3:0]          cache;
    bit [2:0]          prot;
    bit [3:0]          qos;
  } axi_req_t;

  // A request seen on up: its fields, the cycle it appeared, the cycles it has been held and
  // whether it waited while a commit was in flight.
  typedef struct {
    axi_req_t    req;
    longint      a_cyc;
    int unsigned waitc;
    bit          crossed;
  } obs_t;

  int unsigned tb_errors = 0;
  int unsigned tb_prints = 0;
  int unsigned tb_kind_count[string];
  localparam int unsigned MAX_ERROR_PRINTS = 60;
  localparam int unsigned MAX_KIND_PRINTS = 6;

  // Every failure is counted; messages of one kind are printed a few times only.
  function automatic void tb_error(string msg, string kind = "");
    tb_errors++;
    if (kind != "") begin
      if (!tb_kind_count.exists(kind)) tb_kind_count[kind] = 0;
      tb_kind_count[kind]++;
      if (tb_kind_count[kind] > MAX_KIND_PRINTS) return;
    end
    tb_prints++;
    if (tb_prints <= MAX_ERROR_PRINTS) $display("ERROR [%0t ps] %s", $time, msg);
    if (tb_prints == MAX_ERROR_PRINTS) $display("ERROR further error messages suppressed");
  endfunction

  function automatic void tb_error_summary();
    foreach (tb_kind_count[k]) begin
      if (tb_kind_count[k] > MAX_KIND_PRINTS)
        $display("ERROR check '%s' failed %0d times in all", k, tb_kind_count[k]);
    end
  endfunction

  function automatic void tb_info(string msg);
    $display("INFO  [%0t ps] %s", $time, msg);
  endfunction

  // Bytes of a request, from the AXI4 specification: (AxLEN + 1) * 2**AxSIZE.
  function automatic int unsigned req_bytes(axi_req_t r);
    return (int'(r.len) + 1) * (1 << r.size);
  endfunction

  function automatic string req_str(axi_req_t r);
    return $sformatf(
        "id %h addr %h len %0d size %0d burst %0d qos %0d",
        r.id,
        r.addr,
        r.len,
        r.size,
        r.burst,
        r.qos
    );
  endfunction

  function automatic string chan_name(int c);
    case (c)
      CH_AW:   return "AW";
      CH_W:    return "W";
      CH_B:    return "B";
      CH_AR:   return "AR";
      default: return "R";
    endcase
  endfunction

  `include "bsn_qos_tb_txn.svh"
  `include "bsn_qos_tb_mgr.svh"
  `include "bsn_qos_tb_sub.svh"
  `include "bsn_qos_tb_cfg_drv.svh"
  `include "bsn_qos_tb_axi_chk.svh"
  `include "bsn_qos_tb_model.svh"
  `include "bsn_qos_tb_env.svh"
  `include "bsn_qos_tb_test.svh"
  `include "bsn_qos_tb_test_passthru.svh"
  `include "bsn_qos_tb_test_latency.svh"
  `include "bsn_qos_tb_test_bucket.svh"
  `include "bsn_qos_tb_test_depth.svh"
  `include "bsn_qos_tb_test_outst.svh"
  `include "bsn_qos_tb_test_atomic_outst.svh"
  `include "bsn_qos_tb_test_qos_ovr.svh"
  `include "bsn_qos_tb_test_urgency.svh"
  `include "bsn_qos_tb_test_commit.svh"
  `include "bsn_qos_tb_test_counters.svh"
  `include "bsn_qos_tb_test_saturation.svh"
  `include "bsn_qos_tb_test_reset_traffic.svh"
  `include "bsn_qos_tb_test_random.svh"
  `include "bsn_qos_tb_test_full_rate.svh"
endpackage
