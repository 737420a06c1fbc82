// Formal wrapper of bsn_arb_2class.
//
// Free inputs: rst, req_lo, req_hi, lo_end, hi_end; rst is assumed high in the first cycle.
// A reference run count kept here from the specification (high-class units that ended granted
// while the low class requested and lost; cleared when a granted low-class unit ends and, with
// LO_IDLE_CLEARS, when the low class does not request; the turn is the count at RUN) gives the
// expected turn and grants. Properties: at most one grant, only to a requester, one whenever
// either class requests; lo_turn equals the reference turn; gnt_hi equals req_hi unless it is
// the turn of a requesting low class; the run count never passes RUN. Bound: the high-class
// units that end while the low class requests without a grant, counted since its last grant or
// idle cycle, never pass RUN.
module bsn_arb_2class_formal #(
    parameter int unsigned RUN            = 4,
    parameter bit          LO_IDLE_CLEARS = 1'b0
) (
    input logic clk,
    input logic rst,
    input logic req_lo,
    input logic req_hi,
    input logic lo_end,
    input logic hi_end
);

  localparam int unsigned RefW = $clog2(RUN + 2);

  logic gnt_lo;
  logic gnt_hi;
  logic lo_turn;

  bsn_arb_2class #(
      .RUN           (RUN),
      .LO_IDLE_CLEARS(LO_IDLE_CLEARS)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .req_lo (req_lo),
      .req_hi (req_hi),
      .lo_end (lo_end),
      .hi_end (hi_end),
      .gnt_lo (gnt_lo),
      .gnt_hi (gnt_hi),
      .lo_turn(lo_turn)
  );

  logic            f_past_valid = 1'b0;
  logic [RefW-1:0] ref_run;
  logic [RefW-1:0] lo_wait;
  logic            ref_turn;
  logic            lost;

  assign ref_turn = (ref_run == RefW'(RUN));
  assign lost     = req_lo && gnt_hi && hi_end;

  always_ff @(posedge clk) begin
    f_past_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_run <= '0;
      lo_wait <= '0;
    end else begin
      if ((gnt_lo && lo_end) || (LO_IDLE_CLEARS && !req_lo)) begin
        ref_run <= '0;
      end else if (lost) begin
        ref_run <= ref_run + RefW'(1);
      end
      if (!req_lo || gnt_lo) begin
        lo_wait <= '0;
      end else if (lost) begin
        lo_wait <= lo_wait + RefW'(1);
      end
    end
  end

  always_comb begin
    if (!f_past_valid) begin
      assume (rst);
    end
    if (f_past_valid) begin
      assert (!(gnt_lo && gnt_hi));
      assert (!gnt_lo || req_lo);
      assert (!gnt_hi || req_hi);
      assert (!(req_lo || req_hi) || gnt_lo || gnt_hi);
      assert (lo_turn == ref_turn);
      assert (gnt_hi == (req_hi && !(req_lo && ref_turn)));
      assert (ref_run <= RefW'(RUN));
      assert (lo_wait <= RefW'(RUN));
    end
  end

endmodule
