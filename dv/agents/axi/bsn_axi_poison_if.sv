// bsn_axi_poison_if: the AXI5 poison signals of one AXI port, kept beside the port's bsn_axi_if
// in the testbench. Function: one poison bit per 64-bit granule of the data bus (AMBA AXI5,
// data protection: WPOISON, RPOISON); a 32-bit or 64-bit port uses bit 0. The harness joins it
// to the top's ini_wpoison / ini_rpoison or tgt_wpoison / tgt_rpoison flat ports of that index;
// the manager driver drives WPOISON with each W beat, the subordinate driver RPOISON with each R
// beat, and the monitors sample both at the W and R handshakes.
// Latency: none (wires). Handshake: W's and R's (VALID and READY of the port).
interface bsn_axi_poison_if;
  logic [1:0] wpoison;  // AXI5 WPOISON, bit g: granule g of WDATA is poisoned
  logic [1:0] rpoison;  // AXI5 RPOISON, bit g: granule g of RDATA is poisoned
endinterface
