// Classes of the width and clock adapter unit testbench (dv/tb/adapter). Written from the
// adapter specification only. Both AXI sides are seen through 128-bit testbench interfaces; the
// top bridges them to the adapter's actual widths (low lanes).
package tb_adapter_pkg;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned MAX_W = 128;
  localparam int unsigned MAX_BYTES = MAX_W / 8;
  localparam int unsigned NUM_IDS = 1 << ID_W;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [MAX_W-1:0] data_t;
  typedef logic [MAX_BYTES-1:0] strb_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // One AW or AR request.
  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     size;
    logic [1:0]      burst;
    logic            lock;
    logic [3:0]      cache;
    logic [2:0]      prot;
    logic [3:0]      qos;
  } req_t;

  // One W beat.
  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
  } w_beat_t;

  typedef virtual bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(MAX_W),
      .ID_W  (ID_W)
  ) axi_vif_t;
  typedef virtual tb_adapter_clk_if clk_vif_t;

  `include "tb_adapter_log.svh"
  `include "tb_adapter_axi.svh"
  `include "tb_adapter_errmap.svh"
  `include "tb_adapter_cfg.svh"
  `include "tb_adapter_mem.svh"
  `include "tb_adapter_burst.svh"
  `include "tb_adapter_conv.svh"
  `include "tb_adapter_seq.svh"
  `include "tb_adapter_mgr.svh"
  `include "tb_adapter_sub.svh"
  `include "tb_adapter_agent_chk.svh"
  `include "tb_adapter_ni_chk.svh"
  `include "tb_adapter_env.svh"
  `include "tb_adapter_test.svh"
  `include "tb_adapter_test_random_rw.svh"
  `include "tb_adapter_test_narrow.svh"
  `include "tb_adapter_test_fixed_wrap.svh"
  `include "tb_adapter_test_long_bursts.svh"
  `include "tb_adapter_test_errors.svh"
  `include "tb_adapter_test_backpressure.svh"
  `include "tb_adapter_test_throughput.svh"
  `include "tb_adapter_test_reset_traffic.svh"
  `include "tb_adapter_test_latency.svh"

endpackage
