// bsn_rtr_pm: clock-gating controller of one router, on the ungated noc_clk.
// Function: sleeper side: after IDLE_TIME consecutive idle cycles (rtr_idle) the router asks
// every built input link to let it sleep (sleep_req, state REQ); with every sleep_ack high and
// the router still idle it gates its clock (SLEEP); any wake (or idle_time 0) ungates it and
// withdraws sleep_req (RELEASE), and RUN follows once every sleep_ack has fallen. A cycle in REQ
// with the router not idle or with a wake aborts the request (RELEASE). Transmitter side: one
// bsn_pm_nbr per built output port answers the neighbour behind it (hold masks the port's
// credits in the router). A 32-bit saturating counter counts the cycles in SLEEP. hold_run
// (node bypass: the router is failed, or the fault map changes this router's handshake partners)
// keeps the controller out of sleep: no request in that cycle, REQ and SLEEP go to RELEASE, RUN
// does not count idle cycles.
// Latency: clk_en is registered: the router's last gclk edge is the one that enters SLEEP, and
// gclk runs again from the second edge after the cycle in which SLEEP saw wake. sleep_req falls
// at the edge at which clk_en rises. idle_q is rtr_idle registered once.
// Handshakes: four-phase sleep_req / sleep_ack per link, wake as a level (bsn_pm_if; the router
// document's clock-gating section fixes the sequence). idle_time == 0 keeps the controller in
// RUN with clk_en high in every cycle. hold_run withdraws sleep_req in its own cycle (not
// registered), so a transmitter sees the request low in every cycle of hold_run.
module bsn_rtr_pm
  import bsn_pkg::*;
#(
    parameter logic        [NUM_PORTS-1:0] PORTS_BUILT = '1,  // index = port_e
    parameter int unsigned                 IDLE_W      = 16,
    parameter int unsigned                 CNT_W       = 32
) (
    // Clock (ungated noc_clk) and synchronous reset
    input  logic                 clk,
    input  logic                 rst,
    // Settings (noc_clk): idle time, 0 turns gating off; clear of the gated-cycle counter
    input  logic [   IDLE_W-1:0] idle_time,
    input  logic                 cnt_clear,
    // Node bypass: hold out of sleep (no request; combinational into sleep_req)
    input  logic                 hold_run,
    // Router status (from the router's registers on gclk) and credit masks to it, per port
    input  logic                 rtr_idle,
    input  logic [NUM_PORTS-1:0] out_valid,      // flit in ST or output register
    input  logic [NUM_PORTS-1:0] out_want,       // a flit waits for the port
    output logic [NUM_PORTS-1:0] out_hold,       // mask the port's credits
    // Sleeper side, per input port: handshake with the transmitter behind it
    output logic [NUM_PORTS-1:0] in_sleep_req,
    input  logic [NUM_PORTS-1:0] in_sleep_ack,
    input  logic [NUM_PORTS-1:0] in_wake,
    // Transmitter side, per output port: handshake with the receiver behind it
    input  logic [NUM_PORTS-1:0] out_sleep_req,
    output logic [NUM_PORTS-1:0] out_sleep_ack,
    output logic [NUM_PORTS-1:0] out_wake,
    // Clock enable of the router's clock gate, state and counters
    output logic                 clk_en,
    output logic                 asleep,
    output logic                 idle_q,
    output logic [    CNT_W-1:0] gated_cnt,
    output logic                 gated_sat
);

  if (!PORTS_BUILT[PORT_L]) begin : g_bad_ports
    $error("bsn_rtr_pm: the local port must be built");
  end
  if ((IDLE_W < 1) || (CNT_W < 2)) begin : g_bad_widths
    $error("bsn_rtr_pm: IDLE_W must be at least 1 and CNT_W at least 2");
  end

  localparam logic [NUM_PORTS-1:0] Built = PORTS_BUILT;

  typedef enum logic [1:0] {
    PM_RUN     = 2'd0,
    PM_REQ     = 2'd1,
    PM_SLEEP   = 2'd2,
    PM_RELEASE = 2'd3
  } pm_state_e;

  pm_state_e              state_q;
  pm_state_e              state_d;
  logic      [IDLE_W-1:0] idle_cnt_q;
  logic      [IDLE_W-1:0] idle_cnt_d;
  logic      [IDLE_W-1:0] idle_last_q;  // idle_time - 1: the count at which REQ follows
  logic                   gating_off_q;  // idle_time == 0
  logic                   en_q;
  logic                   idle_reg_q;
  logic      [ CNT_W-1:0] cnt_q;
  logic                   any_wake;
  logic                   any_ack;
  logic                   all_ack;

  assign any_wake = |(in_wake & Built);
  assign any_ack  = |(in_sleep_ack & Built);
  assign all_ack  = &(in_sleep_ack | ~Built);

  // Settings registered once, so that the idle comparison starts from registers.
  always_ff @(posedge clk) begin
    if (rst) begin
      idle_last_q  <= '0;
      gating_off_q <= 1'b1;
    end else begin
      idle_last_q  <= idle_time - IDLE_W'(1);
      gating_off_q <= (idle_time == '0);
    end
  end

  // Idle cycles are counted toward a request only while gating is on and no hold applies.
  logic count_idle;
  assign count_idle = (state_q == PM_RUN) && rtr_idle && !gating_off_q && !hold_run;

  // Consecutive idle cycles before this one, in RUN (saturating).
  always_comb begin
    idle_cnt_d = '0;
    if (count_idle && (idle_cnt_q != '1)) begin
      idle_cnt_d = idle_cnt_q + IDLE_W'(1);
    end else if (count_idle) begin
      idle_cnt_d = idle_cnt_q;
    end
  end

  // State: the request is aborted by any sign of traffic or a hold, and the clock stops only
  // from a cycle in which the router is idle and every transmitter holds its flits.
  always_comb begin
    state_d = state_q;
    case (state_q)
      PM_RUN: begin
        if (count_idle && (idle_cnt_q >= idle_last_q)) state_d = PM_REQ;
      end
      PM_REQ: begin
        if (!rtr_idle || any_wake || gating_off_q || hold_run) state_d = PM_RELEASE;
        else if (all_ack) state_d = PM_SLEEP;
      end
      PM_SLEEP: begin
        if (any_wake || gating_off_q || hold_run) state_d = PM_RELEASE;
      end
      default: begin
        if (!any_ack) state_d = PM_RUN;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q    <= PM_RUN;
      idle_cnt_q <= '0;
      en_q       <= 1'b1;
      idle_reg_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      idle_cnt_q <= idle_cnt_d;
      en_q       <= (state_d != PM_SLEEP);
      idle_reg_q <= rtr_idle;
    end
  end

  // Gated-cycle counter: every cycle in SLEEP, saturating; a clear wins.
  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_q <= '0;
    end else if (cnt_clear) begin
      cnt_q <= '0;
    end else if ((state_q == PM_SLEEP) && (cnt_q != '1)) begin
      cnt_q <= cnt_q + CNT_W'(1);
    end
  end

  // The clock runs while reset is applied, so that the router's synchronous reset takes effect.
  assign clk_en    = en_q || rst;
  assign asleep    = (state_q == PM_SLEEP);
  assign idle_q    = idle_reg_q;
  assign gated_cnt = cnt_q;
  assign gated_sat = (cnt_q == '1);

  // The request of REQ and SLEEP, withdrawn at once under a hold (the transmitters' partners
  // may change in that cycle).
  logic requesting;
  assign requesting   = ((state_q == PM_REQ) || (state_q == PM_SLEEP)) && !hold_run;
  assign in_sleep_req = requesting ? Built : '0;

  // Transmitter side of every built output port.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    if (Built[o]) begin : g_built
      bsn_pm_nbr u_nbr (
          .clk       (clk),
          .rst       (rst),
          .sleep_req (out_sleep_req[o]),
          .sleep_ack (out_sleep_ack[o]),
          .wake      (out_wake[o]),
          .link_valid(out_valid[o]),
          .want      (out_want[o]),
          .hold      (out_hold[o])
      );
    end else begin : g_absent
      assign out_sleep_ack[o] = 1'b0;
      assign out_wake[o]      = 1'b0;
      assign out_hold[o]      = 1'b0;

      logic unused_out;
      assign unused_out = ^{out_sleep_req[o], out_valid[o], out_want[o]};
    end
  end

endmodule
