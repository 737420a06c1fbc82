// bsn_qos_amo_ids: outstanding atomic IDs that return read data, for the read outstanding count
// of the QoS regulator.
// Function: one flag per AXI ID, set at the AW handshake on dn of an atomic that returns R
// (AWATOP[5] set: AtomicLoad, AtomicSwap, AtomicCompare) and cleared at the RLAST handshake on
// up with that RID. AXI5 keeps an atomic's ID unique among all outstanding transactions of both
// directions while the atomic is outstanding, so an R burst whose RID has its flag set is the
// atomic's and ends no read: rd_end is the RLAST handshake of an AR transaction only. The
// atomic itself ends once, in the write count, at its B handshake.
// Timing: the lookup is one 2**ID_W:1 multiplexer (depth ID_W) from the flag flops, selected by
// RID, ahead of the count's next-state logic; no search over entries.
// Latency: a flag is set from the cycle after the AW handshake; an atomic's first R beat follows
// its AW handshake by the trip through the adapter and the fabric, never in the same cycle.
// Handshakes: none (observes the AW handshake on dn and the R handshake on up).
module bsn_qos_amo_ids #(
    parameter int unsigned ID_W = 8
) (
    // Clock and synchronous reset (agent domain)
    input  logic            clk,
    input  logic            rst,
    // AW handshake on dn with its ID and AWATOP
    input  logic            aw_hs,
    input  logic [ID_W-1:0] awid,
    input  logic [     5:0] awatop,
    // R handshake with RLAST on up, with its ID
    input  logic            rlast_hs,
    input  logic [ID_W-1:0] rid,
    // RLAST handshake of a read (AR) transaction: the end of one counted read
    output logic            rd_end
);

  // One flag per ID: the structure's size follows the ID width, and an ID space wider than this
  // would want a table sized by the outstanding atomics instead.
  localparam int unsigned MAX_ID_W = 10;
  localparam int unsigned NUM_IDS = 2 ** ID_W;
  // AWATOP[5] set: the atomic returns R beats (AtomicLoad, AtomicSwap, AtomicCompare).
  localparam int unsigned ATOP_RDATA_BIT = 5;

  if ((ID_W < 1) || (ID_W > MAX_ID_W)) begin : g_bad_id_w
    $error("bsn_qos_amo_ids: ID_W must be 1 to 10 (one flag per ID)");
  end

  logic [NUM_IDS-1:0] amo_q;
  logic [NUM_IDS-1:0] amo_set;
  logic [NUM_IDS-1:0] amo_clr;
  logic               rid_amo;

  assign rid_amo = amo_q[rid];
  assign rd_end  = rlast_hs && !rid_amo;

  // Set and clear never meet on one ID: the atomic's AW precedes its own R. The clear takes the
  // RLAST handshake alone, not the lookup: on an ID whose flag is clear it changes nothing, and
  // the lookup's multiplexer stays off the flags' next state.
  always_comb begin
    amo_set       = '0;
    amo_clr       = '0;
    amo_set[awid] = aw_hs && awatop[ATOP_RDATA_BIT];
    amo_clr[rid]  = rlast_hs;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      amo_q <= '0;
    end else begin
      amo_q <= (amo_q & ~amo_clr) | amo_set;
    end
  end

endmodule
