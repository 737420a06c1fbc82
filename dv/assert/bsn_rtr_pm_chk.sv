// Bound checker of bsn_rtr_pm, the clock-gating controller of one router (bound into every
// instance by bsn_pm_bind.sv).
// Sleeper side: in SLEEP the router is idle in every cycle (no flit arrives on any link, every
// FIFO is empty, every credit is back and none is owed), so no flit is sent to a sleeping router
// and no credit is lost; SLEEP is entered only from REQ in a cycle with the router idle and every
// built link acknowledging; the clock enable is low only in SLEEP and high once idle_time has
// been 0 for two cycles. Per built input link: sleep_ack only while sleep_req is high or in the
// cycle after it fell; sleep_ack does not fall while sleep_req stays high; wake only while
// sleep_req was high in the cycle before; sleep_req rises only with sleep_ack low.
// Transmitter side, per built output port: no flit in the output register while the receiver's
// acknowledgement is high.
// Checks start after the first reset and are off while rst is high. Next-cycle properties are
// written |-> ##1 (Verilator 5.052 mis-evaluates |=> on nets declared in a generate loop).
module bsn_rtr_pm_chk
  import bsn_pkg::*;
#(
    parameter logic [NUM_PORTS-1:0] PORTS_BUILT = '1
) (
    input logic                 clk,
    input logic                 rst,
    input logic [         15:0] idle_time,
    input logic                 rtr_idle,
    input logic                 asleep,
    input logic                 clk_en,
    input logic [          1:0] state,
    input logic [NUM_PORTS-1:0] in_sleep_req,
    input logic [NUM_PORTS-1:0] in_sleep_ack,
    input logic [NUM_PORTS-1:0] in_wake,
    input logic [NUM_PORTS-1:0] out_sleep_ack,
    input logic [NUM_PORTS-1:0] out_valid
);
  localparam logic [1:0] StateReq = 2'd1;

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  logic all_ack;
  assign all_ack = &(in_sleep_ack | ~PORTS_BUILT);

  a_sleep_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) asleep |-> rtr_idle)
  else $error("bsn_rtr_pm_chk: router not idle in SLEEP (a flit or credit reached a sleeper)");

  a_sleep_entry :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (!asleep ##1 asleep) |-> $past(
      state == StateReq && rtr_idle && all_ack
  ))
  else $error("bsn_rtr_pm_chk: SLEEP entered without REQ, idle and every acknowledgement");

  a_en_sleep :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !clk_en |-> asleep)
  else $error("bsn_rtr_pm_chk: clock enable low outside SLEEP");

  a_off_awake :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (idle_time == '0) ##1 (idle_time == '0) |-> ##1 clk_en)
  else $error("bsn_rtr_pm_chk: clock gated with idle_time 0");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    if (PORTS_BUILT[p]) begin : g_built
      a_ack_req :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          in_sleep_ack[p] && !in_sleep_req[p] |-> $past(
          in_sleep_req[p]
      ))
      else $error("bsn_rtr_pm_chk: sleep_ack of port %0d without sleep_req", p);

      a_ack_hold :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          in_sleep_req[p] && in_sleep_ack[p] |-> ##1 (in_sleep_ack[p] || !in_sleep_req[p]))
      else $error("bsn_rtr_pm_chk: sleep_ack of port %0d fell while sleep_req stayed", p);

      a_wake_req :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) in_wake[p] |-> $past(
          in_sleep_req[p]
      ))
      else $error("bsn_rtr_pm_chk: wake of port %0d without sleep_req", p);

      a_req_rise :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          !in_sleep_req[p] ##1 in_sleep_req[p] |-> !in_sleep_ack[p])
      else $error("bsn_rtr_pm_chk: sleep_req of port %0d rose with sleep_ack high", p);

      a_tx_quiet :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          out_sleep_ack[p] |-> !out_valid[p])
      else $error("bsn_rtr_pm_chk: flit sent on port %0d to a receiver that acknowledged", p);
    end
  end

  c_sleep :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) !asleep ##1 asleep);
  c_abort :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      (state == StateReq) ##1 (state == 2'd3));

endmodule
