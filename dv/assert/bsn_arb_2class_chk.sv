// Bound checker of bsn_arb_2class (bound into every instance by bsn_common_bind.sv).
//
// Cell: at most one grant, only to a requester, one whenever either class requests. Reference
// model from the cell's specification: a run count of high-class units that ended granted while
// the low class requested and lost, cleared when a granted low-class unit ends (and, with
// LO_IDLE_CLEARS, in a cycle in which the low class does not request); the low class's turn is
// the count at RUN. The turn output equals the reference, the high class wins exactly when it
// requests and it is not the turn of a requesting low class, and the count never passes RUN.
// Bound: the high-class units that end while the low class requests without a grant, counted
// since its last grant or idle cycle, never pass RUN. Checks start after the first reset and are
// off while rst is high.
module bsn_arb_2class_chk #(
    parameter int unsigned RUN            = 4,
    parameter bit          LO_IDLE_CLEARS = 1'b0
) (
    input logic clk,
    input logic rst,
    input logic req_lo,
    input logic req_hi,
    input logic lo_end,
    input logic hi_end,
    input logic gnt_lo,
    input logic gnt_hi,
    input logic lo_turn
);

  bit          reset_seen;
  int unsigned ref_run;
  int unsigned lo_wait;
  bit          ref_turn;
  bit          lost;

  initial reset_seen = 1'b0;

  assign ref_turn = (ref_run == RUN);
  assign lost     = req_lo && gnt_hi && hi_end;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      ref_run    <= 0;
      lo_wait    <= 0;
    end else begin
      if ((gnt_lo && lo_end) || (LO_IDLE_CLEARS && !req_lo)) begin
        ref_run <= 0;
      end else if (lost) begin
        ref_run <= ref_run + 1;
      end
      if (!req_lo || gnt_lo) begin
        lo_wait <= 0;
      end else if (lost) begin
        lo_wait <= lo_wait + 1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_gnt_one :
  assert property (!(gnt_lo && gnt_hi))
  else $error("bsn_arb_2class_chk: both classes granted");
  a_gnt_req :
  assert property ((!gnt_lo || req_lo) && (!gnt_hi || req_hi))
  else $error("bsn_arb_2class_chk: grant without request");
  a_gnt_some :
  assert property (!(req_lo || req_hi) || gnt_lo || gnt_hi)
  else $error("bsn_arb_2class_chk: requests but no grant");
  a_turn_ref :
  assert property (lo_turn == ref_turn)
  else $error("bsn_arb_2class_chk: low-class turn differs from the reference run count");
  a_gnt_ref :
  assert property (gnt_hi == (req_hi && !(req_lo && ref_turn)))
  else $error("bsn_arb_2class_chk: high-class grant differs from the reference");
  a_run_bound :
  assert property (ref_run <= RUN)
  else $error("bsn_arb_2class_chk: more than RUN high-class units lost in a run");
  a_lo_bound :
  assert property (lo_wait <= RUN)
  else $error("bsn_arb_2class_chk: low class passed by more than RUN high-class units");

endmodule
