// bsn_rob_tb_pkg: classes of the reorder-buffer unit testbench (bsn_rob), written from the unit
// specification and the slot-interface contract, never from the RTL.
// Function: a request-side driver that behaves as the initiator NI (ID tracker per direction,
// burst splitting, slot allocation, local decode errors), a network model that answers every
// allocated slot with response packets out of order on both response VCs and checks the credit
// return, an AXI R/B sink with backpressure, an independent scoreboard (per-ID order, data,
// RRESP, RLAST, merged BRESP, retirement, free-slot offer), the environment and the tests.
// The components are called once per rising clock edge through the environment's tick(): they
// read the values of the cycle before the edge and drive the next cycle's values with
// non-blocking assignments, so they behave as registers around the unit.
// Latency: none. Handshakes: bsn_rob_if, bsn_link_if (credits), AXI R and B valid/ready.
package bsn_rob_tb_pkg;
  import bsn_pkg::*;

  // Widest configuration; narrower builds use the low bits.
  localparam int unsigned MAX_FLIT_W = 128;
  localparam int unsigned MAX_SIDE_W = MAX_FLIT_W / 8;
  localparam int unsigned MAX_ENTRIES = 64;
  localparam int unsigned MAX_STREAMS = 16;
  localparam int unsigned MAX_IDS = 256;
  localparam int unsigned NUM_DIRS = 2;  // index 0: read (R), 1: write (B)
  localparam int unsigned DIR_R = 0;
  localparam int unsigned DIR_B = 1;
  localparam int unsigned RSP_VC_NUM = 2;  // response VCs 2 (escape) and 3 (adaptive)
  localparam longint NEVER = 64'sh3fff_ffff_ffff_ffff;

  typedef logic [MAX_FLIT_W-1:0] data_t;
  typedef logic [MAX_SIDE_W-1:0] side_t;

  // Values of every unit port in one cycle, as sampled at the following clock edge.
  typedef struct {
    bit rst;
    // slot interface
    bit free_valid;
    int unsigned free_slot;
    bit [bsn_pkg::GEN_W-1:0] free_gen;
    bit alloc_req;  // request of the testbench; alloc_valid = alloc_req && free_valid
    bit alloc_valid;
    bit lerr_valid;
    int unsigned lerr_slot;
    bit retire_r_valid;
    int unsigned retire_r_stream;
    bit retire_b_valid;
    int unsigned retire_b_stream;
    // response link
    bit in_valid;
    flit_type_e in_ftype;
    vc_t in_vc;
    data_t in_data;
    side_t in_side;
    bit crd_valid;
    vc_t crd_vc;
    // AXI R and B
    int unsigned rid;
    data_t rdata;
    bit [1:0] rresp;
    bit rlast;
    bit rvalid;
    bit rready;
    int unsigned bid;
    bit [1:0] bresp;
    bit bvalid;
    bit bready;
  } rob_smp_t;

  // Error count of the testbench and the current cycle for messages.
  int unsigned tb_errors = 0;
  longint tb_cycle = 0;
  localparam int unsigned MAX_ERROR_PRINTS = 40;

  localparam int unsigned MAX_KIND_PRINTS = 6;
  int unsigned tb_prints = 0;
  int unsigned tb_kind_count[string];

  // One failed check. Messages of one kind are printed a few times only, so that a check that
  // fails in every cycle does not hide the others; every failure is counted.
  function automatic void tb_error(string msg, string kind = "");
    tb_errors++;
    if (kind != "") begin
      if (!tb_kind_count.exists(kind)) tb_kind_count[kind] = 0;
      tb_kind_count[kind]++;
      if (tb_kind_count[kind] > MAX_KIND_PRINTS) return;
    end
    tb_prints++;
    if (tb_prints <= MAX_ERROR_PRINTS) $display("ERROR cycle %0d: %s", tb_cycle, msg);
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
    $display("INFO  cycle %0d: %s", tb_cycle, msg);
  endfunction

  function automatic string resp_name(bit [1:0] r);
    case (r)
      2'b00:   return "OKAY";
      2'b01:   return "EXOKAY";
      2'b10:   return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  // Weighted choice of a response code; w holds the weights of OKAY, EXOKAY, SLVERR, DECERR.
  function automatic bit [1:0] pick_resp(int unsigned w[4]);
    int unsigned sum;
    int unsigned r;
    sum = w[0] + w[1] + w[2] + w[3];
    if (sum == 0) return 2'b00;
    r = $urandom_range(sum - 1, 0);
    for (int i = 0; i < 4; i++) begin
      if (r < w[i]) return 2'(i);
      r -= w[i];
    end
    return 2'b00;
  endfunction

  // String choice; a ternary of string literals of different lengths would pad the shorter one.
  function automatic string str_if(bit c, string a, string b);
    if (c) return a;
    return b;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  typedef class bsn_rob_tb_txn;

  `include "bsn_rob_tb_cfg.svh"
  `include "bsn_rob_tb_part.svh"
  `include "bsn_rob_tb_txn.svh"
  `include "bsn_rob_tb_pkt.svh"
  `include "bsn_rob_tb_port_base.svh"
  `include "bsn_rob_tb_port.svh"
  `include "bsn_rob_tb_sb.svh"
  `include "bsn_rob_tb_net.svh"
  `include "bsn_rob_tb_req_drv.svh"
  `include "bsn_rob_tb_axi_sink.svh"
  `include "bsn_rob_tb_env.svh"
  `include "bsn_rob_tb_test.svh"
  `include "bsn_rob_tb_test_same_id_reversed.svh"
  `include "bsn_rob_tb_test_random_ooo.svh"
  `include "bsn_rob_tb_test_r_backpressure.svh"
  `include "bsn_rob_tb_test_write_merge.svh"
  `include "bsn_rob_tb_test_local_decerr.svh"
  `include "bsn_rob_tb_test_latency.svh"
  `include "bsn_rob_tb_test_throughput.svh"
  `include "bsn_rob_tb_test_reset_traffic.svh"
  `include "bsn_rob_tb_test_b_gather.svh"

endpackage
