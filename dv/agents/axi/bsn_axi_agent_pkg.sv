// bsn_axi_agent_pkg: the AXI4 manager and subordinate agents of the class-based environment.
// Every agent works on a bsn_axi_if with 40-bit addresses, 128-bit data and 16-bit IDs; a
// narrower port uses the low byte lanes (bus_bytes) and the low ID bits; AWATOP travels on a
// bsn_axi_atop_if and WPOISON / RPOISON on a bsn_axi_poison_if beside it (declared here, outside
// the package, as an interface must be).
`include "bsn_axi_atop_if.sv"
`include "bsn_axi_poison_if.sv"
package bsn_axi_agent_pkg;
  import bsn_tb_common_pkg::*;

  localparam int unsigned TB_ADDR_W = 40;
  localparam int unsigned TB_DATA_W = 128;
  localparam int unsigned TB_ID_W = 16;
  localparam int unsigned TB_STRB_W = TB_DATA_W / 8;

  typedef virtual bsn_axi_if #(
      .ADDR_W(TB_ADDR_W),
      .DATA_W(TB_DATA_W),
      .ID_W  (TB_ID_W)
  ) bsn_axi_vif_t;

  typedef virtual bsn_axi_atop_if bsn_atop_vif_t;
  typedef virtual bsn_axi_poison_if bsn_poison_vif_t;

  typedef bit [TB_ADDR_W-1:0] tb_addr_t;
  typedef bit [TB_DATA_W-1:0] tb_data_t;
  typedef bit [TB_STRB_W-1:0] tb_strb_t;
  typedef bit [TB_ID_W-1:0] tb_id_t;

  typedef enum bit {
    AXI_RD = 1'b0,
    AXI_WR = 1'b1
  } axi_dir_e;

  typedef enum int {
    CH_AW        = 0,
    CH_W         = 1,
    CH_B         = 2,
    CH_AR        = 3,
    CH_R         = 4,
    AXI_CHAN_NUM = 5
  } axi_chan_e;

  typedef enum int {
    SUB_ORDER_FIFO,
    SUB_ORDER_RANDOM,
    SUB_ORDER_REVERSE
  } sub_order_e;

  // AxBURST and xRESP encodings of the AMBA AXI4 specification.
  localparam bit [1:0] BURST_FIXED_C = 2'b00;
  localparam bit [1:0] BURST_INCR_C = 2'b01;
  localparam bit [1:0] BURST_WRAP_C = 2'b10;
  localparam bit [1:0] RESP_OKAY_C = 2'b00;
  localparam bit [1:0] RESP_EXOKAY_C = 2'b01;
  localparam bit [1:0] RESP_SLVERR_C = 2'b10;
  localparam bit [1:0] RESP_DECERR_C = 2'b11;

  typedef class bsn_axi_mon;

  `include "bsn_axi_amo_alu.sv"
  `include "bsn_axi_poison.sv"
  `include "bsn_axi_txn.sv"
  `include "bsn_axi_timing.sv"
  `include "bsn_axi_mem.sv"
  `include "bsn_axi_listener.sv"
  `include "bsn_axi_mon.sv"
  `include "bsn_axi_mgr_driver.sv"
  `include "bsn_axi_sub_knobs.sv"
  `include "bsn_axi_sub_driver.sv"
  `include "bsn_axi_mgr_agent.sv"
  `include "bsn_axi_sub_agent.sv"
  `include "bsn_axi_seq.sv"
  `include "bsn_axi_rand_seq.sv"
endpackage
