// bsn_ni_inj: error injection of one network interface (error-protection document, error
// injection), for the initiator NI (W beats, request headers) and the target NI (R beats,
// response headers).
// Function: an ARM pulse for this NI (RAS_INJ.ARM qualified with the NI's node) stores the kind
// and granule and arms; while armed, the next flit of that kind that the NI loads into its
// output register gets the chosen generated bit inverted: hpar (header bit HPAR_BIT) or tpar
// (TPAR_BIT) of the next head flit of a packet, or the data parity of granule gran of the next
// data beat. The flip happens once; the NI is then disarmed and done pulses. A new ARM re-arms
// with its own settings (an ARM in the cycle of a flip arms again after it). With one granule
// per flit GRAN is ignored; an ARM of kind 3 (reserved) arms nothing and is done at once.
// Latency: the flip masks are combinational from the armed state and the load strobes (two
// gates before the output register); done is registered, one cycle after the flip.
// Handshakes: arm and done are one-cycle pulses in noc_clk.
module bsn_ni_inj #(
    parameter int unsigned PAR_N = 2  // granules of a flit
) (
    // Clock and synchronous reset
    input  logic                           clk,
    input  logic                           rst,
    // Injection request (RAS_INJ of this NI): arm pulse, kind, granule
    input  logic                           arm,
    input  logic [                    1:0] kind,
    input  logic                           gran,
    // Output register loads of this cycle: the head flit of a packet, a data beat
    input  logic                           load_head,
    input  logic                           load_data,
    // Bits to invert in the loaded flit: low ROUTE_HDR_W + 16 header bits, data parity
    output logic [bsn_ras_pkg::TPAR_BIT:0] hdr_flip,
    output logic [              PAR_N-1:0] dpar_flip,
    // Injection done (one-cycle pulse)
    output logic                           done
);
  import bsn_ras_pkg::*;

  if ((PAR_N < 1) || (PAR_N > MAX_GRANS)) begin : g_bad_par_n
    $error("bsn_ni_inj: PAR_N must be 1 to MAX_GRANS");
  end

  logic      armed_q;
  inj_kind_e kind_q;
  logic      gran_q;
  logic      fire;
  logic      done_q;
  logic      arm_none;

  // An ARM of the reserved kind injects nothing: it only gives done, so that DONE follows it.
  assign arm_none = arm && (kind == 2'd3);

  assign fire = armed_q && (((kind_q == INJ_HPAR) || (kind_q == INJ_TPAR)) ? load_head :
                            (kind_q == INJ_DPAR) && load_data);

  always_comb begin
    hdr_flip = '0;
    if (armed_q && load_head) begin
      hdr_flip[HPAR_BIT] = (kind_q == INJ_HPAR);
      hdr_flip[TPAR_BIT] = (kind_q == INJ_TPAR);
    end
  end

  always_comb begin
    dpar_flip = '0;
    for (int unsigned g = 0; g < PAR_N; g++) begin
      dpar_flip[g] = armed_q && load_data && (kind_q == INJ_DPAR) &&
          ((PAR_N == 1) || (32'(gran_q) == g));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      armed_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      armed_q <= (arm && !arm_none) || (armed_q && !fire);
      done_q  <= fire || arm_none;
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      kind_q <= inj_kind_e'(kind);
      gran_q <= gran;
    end
  end

  assign done = done_q;

endmodule
