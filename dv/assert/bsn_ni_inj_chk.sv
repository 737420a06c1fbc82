// Bound checker of bsn_ni_inj (bound into every instance by bsn_ni_ras_bind.sv).
// One-hot: at most one bit of the flip masks per cycle, only hpar or tpar of a head and only a
// data parity bit of a data beat, each only on a load of that kind. Once: a flip needs an arm
// since the last flip (reference armed flag: set by arm, cleared by a flip without an arm).
// Done: exactly in the cycle after a flip or after an ARM of the reserved kind 3 (which arms
// nothing). Checks start after the first reset and are off while
// rst is high. Next-cycle properties are written |-> ##1.
module bsn_ni_inj_chk
  import bsn_ras_pkg::*;
#(
    parameter int unsigned PAR_N = 2
) (
    input logic              clk,
    input logic              rst,
    input logic              arm,
    input logic [       1:0] kind,
    input logic              load_head,
    input logic              load_data,
    input logic [TPAR_BIT:0] hdr_flip,
    input logic [ PAR_N-1:0] dpar_flip,
    input logic              done
);
  bit   reset_seen;
  logic armed_ref;
  logic flip;
  logic arm_none;

  initial reset_seen = 1'b0;

  assign flip     = (hdr_flip != '0) || (dpar_flip != '0);
  assign arm_none = arm && (kind == 2'd3);

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      armed_ref  <= 1'b0;
    end else begin
      armed_ref <= (arm && !arm_none) || (armed_ref && !flip);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_flip_onehot :
  assert property ($onehot0({hdr_flip, dpar_flip}))
  else $error("bsn_ni_inj_chk: more than one bit flipped");

  a_hdr_bits :
  assert property ((hdr_flip & ~((TPAR_BIT + 1)'(1) << HPAR_BIT | (TPAR_BIT + 1)'(1) << TPAR_BIT))
      == '0)
  else $error("bsn_ni_inj_chk: a header bit other than hpar or tpar flipped");

  a_hdr_on_head :
  assert property (hdr_flip != '0 |-> load_head)
  else $error("bsn_ni_inj_chk: header bit flipped without a head load");

  a_dpar_on_data :
  assert property (dpar_flip != '0 |-> load_data)
  else $error("bsn_ni_inj_chk: data parity flipped without a data load");

  a_flip_armed :
  assert property (flip |-> armed_ref)
  else $error("bsn_ni_inj_chk: flip without an arm since the last flip");

  a_done_after_flip :
  assert property (flip |-> ##1 done)
  else $error("bsn_ni_inj_chk: no done after a flip");

  a_done_after_none :
  assert property (arm_none |-> ##1 done)
  else $error("bsn_ni_inj_chk: no done after an ARM of kind 3");

  a_done_only_flip :
  assert property (!flip && !arm_none |-> ##1 !done)
  else $error("bsn_ni_inj_chk: done without a flip or an ARM of kind 3");

endmodule
