// Two-class priority arbiter with a run-length starvation guard.
//
// Function: the high class wins whenever it requests, except in the low class's turn, when a
// requesting low class wins. A counter counts high-class units (a packet, a flit or a cycle, as
// hi_end marks their ends) granted while the low class requests and loses; the RUN-th sets the
// low class's turn. The turn and the count clear when a granted low-class unit ends (lo_end),
// and, with LO_IDLE_CLEARS, in every cycle in which the low class does not request, so that only
// RUN lost units in a row count. While the turn is set a requesting low class always wins, so a
// low class that requests is passed by at most RUN high-class units before it is granted.
// Latency: gnt_lo and gnt_hi are combinational from the requests and lo_turn, a register (two
// gates on the requests); the count and the turn change on the clk edge after the grant.
// Handshakes: at most one grant, only to a requester, and one whenever either requests. hi_end
// and lo_end are looked at only in a cycle in which their class is granted.
// Reset: count zero, turn clear.
module bsn_arb_2class #(
    parameter int unsigned RUN            = 4,
    parameter bit          LO_IDLE_CLEARS = 1'b0
) (
    // Clock and synchronous reset
    input  logic clk,
    input  logic rst,
    // Requests of the low and the high class
    input  logic req_lo,
    input  logic req_hi,
    // The granted unit of the class ends in this cycle (tie high when a unit is one grant)
    input  logic lo_end,
    input  logic hi_end,
    // Grants (at most one) and the low class's turn
    output logic gnt_lo,
    output logic gnt_hi,
    output logic lo_turn
);

  if (RUN < 1) begin : g_bad_run
    $error("bsn_arb_2class: RUN must be at least 1");
  end

  // The count runs from 0 to RUN - 1; the RUN-th lost unit sets the turn instead.
  localparam int unsigned CntW = (RUN > 1) ? $clog2(RUN) : 1;
  localparam logic [CntW-1:0] CntLast = CntW'(RUN - 1);

  logic [CntW-1:0] cnt_q;
  logic [CntW-1:0] cnt_d;
  logic            lo_turn_q;
  logic            lo_turn_d;
  logic            lo_lost;
  logic            restart;

  // Grants: the turn is a register, so the priority is two gates on the requests.
  assign gnt_hi  = req_hi && !(req_lo && lo_turn_q);
  assign gnt_lo  = req_lo && !gnt_hi;
  assign lo_turn = lo_turn_q;

  // A high-class unit ends while the low class requests and loses; a low-class unit ends, or
  // the low class is idle where idle cycles break the run.
  assign lo_lost = req_lo && gnt_hi && hi_end;
  assign restart = (gnt_lo && lo_end) || (LO_IDLE_CLEARS && !req_lo);

  // Next count and turn. While the turn is set a requesting low class wins, so no unit is lost
  // and the count stays at zero until the restart.
  always_comb begin
    cnt_d     = cnt_q;
    lo_turn_d = lo_turn_q;
    if (restart) begin
      cnt_d     = '0;
      lo_turn_d = 1'b0;
    end else if (lo_lost) begin
      if (cnt_q == CntLast) begin
        cnt_d     = '0;
        lo_turn_d = 1'b1;
      end else begin
        cnt_d = cnt_q + CntW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_q     <= '0;
      lo_turn_q <= 1'b0;
    end else begin
      cnt_q     <= cnt_d;
      lo_turn_q <= lo_turn_d;
    end
  end

endmodule
