// bsn_link_if: one flit link with its credit return, between routers and between a router and a
// network interface.
// Function: the transmitter drives one flit per cycle (valid, type, VC, payload, sideband); the
// receiver returns at most one credit per cycle (valid and VC) for each flit that leaves its VC
// buffer. There is no ready: a transmitter sends on a VC only while it holds a credit for it, and
// every VC buffer at a receiver holds VC_DEPTH flits (the credit counters start at VC_DEPTH).
// Within one VC the flits of a packet are contiguous (head, bodies, tail); flits of different VCs
// may interleave on the link. Sideband: W byte strobes, or the R response code in bits [1:0].
// Data protection: a data flit carries the even parity and the AXI5 poison of each 64-bit
// granule of its payload (PAR_N bits each); both are zero on header flits.
// Latency: none in the interface; every driver is a register (router output or link register, or
// the NI's own output register). Handshakes: valid only; credit valid only.
interface bsn_link_if #(
    parameter int unsigned FLIT_W = 128
);
  import bsn_pkg::*;

  localparam int unsigned SIDE_W = FLIT_W / 8;
  localparam int unsigned PAR_N = bsn_ras_pkg::grans(FLIT_W);  // granules per flit

  logic                    valid;  // a flit is on the link this cycle
  flit_type_e              ftype;  // head, body, tail, head-tail
  vc_t                     vc;  // VC the flit travels on
  logic       [FLIT_W-1:0] data;  // payload: header or data beat
  logic       [SIDE_W-1:0] side;  // sideband: strobes or response code
  logic       [ PAR_N-1:0] dpar;  // even parity per 64-bit granule of a data flit
  logic       [ PAR_N-1:0] poison;  // AXI5 poison per 64-bit granule of a data flit
  logic                    crd_valid;  // receiver frees one buffer slot of VC crd_vc
  vc_t                     crd_vc;

  modport tx(
      output valid,
      output ftype,
      output vc,
      output data,
      output side,
      output dpar,
      output poison,
      input crd_valid,
      input crd_vc
  );

  modport rx(
      input valid,
      input ftype,
      input vc,
      input data,
      input side,
      input dpar,
      input poison,
      output crd_valid,
      output crd_vc
  );

  modport mon(
      input valid,
      input ftype,
      input vc,
      input data,
      input side,
      input dpar,
      input poison,
      input crd_valid,
      input crd_vc
  );

endinterface
