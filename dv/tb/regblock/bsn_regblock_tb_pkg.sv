// bsn_regblock_tb_pkg: classes of the register-block unit testbench (bsn_regblock), written from
// the register specification, the register description sw/bsn_regs.tsv, the error-handling
// table of the architecture and the handshake-synchronizer specification, never from the RTL.
// Function: the register map read from the register description at time zero, a register and
// error-log reference model, an APB4 manager driver (setup and access phases, random idle gaps,
// PSTRB, PPROT), a monitor of the APB port and the irq output, a decode-error event driver, a
// monitor of tgt_lo_cap on noc_clk, a stand-in regulator per initiator on the regulator
// interfaces, the environment and the tests.
// Drivers and monitors run on clock edges: they sample the values of the cycle before the edge
// and drive the next cycle's values with non-blocking assignments, as registers around the unit.
// Latency: none. Handshakes: APB4 (PSEL, PENABLE, PREADY), decerr_valid pulses.
package bsn_regblock_tb_pkg;
  import bsn_pkg::*;
  import bsn_qos_pkg::*;

  typedef class bsn_regblock_tb_qos_sub;

  localparam int unsigned MAX_INI = 16;  // width of the initiator field of decerr_event_t
  localparam int unsigned APB_WORDS = 1024;  // 4 KB window of 32-bit registers
  localparam int unsigned COUNT_MAX = 65535;  // ERR_STATUS.COUNT saturates here
  localparam longint NEVER = 64'sh3fff_ffff_ffff_ffff;

  typedef enum int unsigned {
    ACC_RO,
    ACC_RW,
    ACC_W1C
  } access_e;

  typedef logic [MAX_INI-1:0] ini_vec_t;
  typedef decerr_event_t ev_info_t[MAX_INI];

  // Error count of the testbench. Messages of one kind are printed a few times only, so that a
  // check that fails in every cycle does not hide the others; every failure is counted.
  int unsigned tb_errors = 0;
  int unsigned tb_prints = 0;
  int unsigned tb_kind_count[string];
  localparam int unsigned MAX_ERROR_PRINTS = 60;
  localparam int unsigned MAX_KIND_PRINTS = 6;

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
      if (tb_kind_count[k] > MAX_KIND_PRINTS) begin
        $display("ERROR check '%s' failed %0d times in all", k, tb_kind_count[k]);
      end
    end
  endfunction

  function automatic void tb_info(string msg);
    $display("INFO  [%0t ps] %s", $time, msg);
  endfunction

  // One of two strings (a conditional operator on string literals pads them to one width).
  function automatic string pick(bit c, string a, string b);
    if (c) return a;
    return b;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // Byte-lane merge of a write: the bytes whose PSTRB bit is set take the write data.
  function automatic logic [31:0] strb_merge(logic [31:0] old, logic [31:0] wdata,
                                             logic [3:0] strb);
    logic [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) v[8*b+:8] = wdata[8*b+:8];
    end
    return v;
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return strb_merge('0, '1, strb);
  endfunction

  // A random decode-error event of initiator ini: address over the whole 40-bit space, ID over
  // the whole 16-bit field, random direction.
  function automatic decerr_event_t rand_event(int unsigned ini);
    decerr_event_t e;
    e.addr     = {8'($urandom), 32'($urandom)};
    e.id       = 16'($urandom);
    e.is_write = 1'($urandom);
    e.ini      = 4'(ini);
    e.kind     = ERR_KIND_DECERR;  // the decode-error path only; KIND is not modelled here
    return e;
  endfunction

  function automatic string event_str(decerr_event_t e);
    return $sformatf("ini %0d %s addr %h id %h", e.ini, pick(e.is_write, "AW", "AR"), e.addr, e.id);
  endfunction

  `include "bsn_regblock_tb_cfg.svh"
  `include "bsn_regblock_tb_reg.svh"
  `include "bsn_regblock_tb_reg_map.svh"
  `include "bsn_regblock_tb_model.svh"
  `include "bsn_regblock_tb_qos_sub.svh"
  `include "bsn_regblock_tb_apb_txn.svh"
  `include "bsn_regblock_tb_apb_drv.svh"
  `include "bsn_regblock_tb_apb_mon.svh"
  `include "bsn_regblock_tb_err_drv.svh"
  `include "bsn_regblock_tb_cap_mon.svh"
  `include "bsn_regblock_tb_env.svh"
  `include "bsn_regblock_tb_test.svh"
  `include "bsn_regblock_tb_test_reset_values.svh"
  `include "bsn_regblock_tb_test_access.svh"
  `include "bsn_regblock_tb_test_pslverr.svh"
  `include "bsn_regblock_tb_test_err_log.svh"
  `include "bsn_regblock_tb_test_irq.svh"
  `include "bsn_regblock_tb_test_lo_cap.svh"
  `include "bsn_regblock_tb_test_slow_noc.svh"
  `include "bsn_regblock_tb_test_reset_mid.svh"
  `include "bsn_regblock_tb_test_cong.svh"
  `include "bsn_regblock_tb_test_qos_commit.svh"
  `include "bsn_regblock_tb_test_qos_snap.svh"
  `include "bsn_regblock_tb_test_mcast.svh"
  `include "bsn_regblock_tb_test_ras_inj.svh"

endpackage
