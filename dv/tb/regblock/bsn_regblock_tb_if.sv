// bsn_regblock_tb_if: testbench side of one bsn_regblock: both clocks and resets, the clock
// settings that the test chooses, the decode-error event inputs, the congestion-value inputs
// and the outputs, the error-injection outputs with their done input (the regulator interfaces
// are separate instances in the top).
// The event vector has the widest width (16 initiators, the width of the initiator field); the
// top connects its low NUM_INI bits to the unit.
// Latency: none. Handshakes: decerr_valid is a one-cycle pulse per event on noc_clk.
interface bsn_regblock_tb_if;
  import bsn_pkg::*;

  localparam int unsigned MaxIni = 16;
  localparam int unsigned MaxNodes = 64;

  logic                                            apb_clk;
  logic                                            noc_clk;
  logic                                            apb_rst;
  logic                                            noc_rst;
  // clock settings, written by the test before clk_run is set
  bit                                              clk_run;
  int unsigned                                     apb_half_ps;
  int unsigned                                     noc_half_ps;
  int unsigned                                     noc_offset_ps;
  // decode-error events (noc_clk)
  logic          [      MaxIni-1:0]                decerr_valid;
  decerr_event_t [      MaxIni-1:0]                decerr_info;
  // congestion values of every node and output port (noc_clk), widest mesh (64 node ids)
  cong_t         [    MaxNodes-1:0][NUM_PORTS-1:0] cong_value;
  // outputs of the unit
  logic          [             7:0]                tgt_lo_cap;
  cong_t                                           cong_base;
  logic                                            irq;
  logic                                            noc_clk_req;
  mcast_mask_t   [MCAST_GROUPS-1:0]                mcast_mask;
  // error injection toward the NIs (noc_clk): the unit's outputs, and the done pulse the test
  // drives
  node_id_t                                        ras_inj_node;
  logic          [             1:0]                ras_inj_kind;
  logic                                            ras_inj_gran;
  logic                                            ras_inj_arm;
  logic                                            ras_inj_done;
endinterface
