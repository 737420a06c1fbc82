// bsn_pm_if: sleep/wake handshake of one link, beside the link's bsn_link_if, for router clock
// gating. The router that receives the link (modport rtr, the sleeper) asks to sleep; the
// transmitter on the far side (modport nbr: a neighbour router or an NI) acknowledges once it has
// nothing in flight toward the sleeper, and from then on treats the sleeper's VCs as holding no
// credit and raises wake when it has a flit for it.
// Function: sleep_req is held high from the request until the sleeper wakes (it falls at the
// edge at which the sleeper's clock enable rises; no flit can reach the sleeper before its clock
// runs); sleep_ack is held high while the transmitter honours the request and drops after
// sleep_req drops; wake is a level, high while sleep_req is high and the transmitter has a flit
// waiting for the sleeper. The sequence of each signal is fixed by the router document's
// clock-gating section; the handshake checker binds to these signals.
// Latency: none in the interface; every driver is a register of its side's clock domain
// (noc_clk; the sleeper's register runs on the ungated clock).
// Handshakes: four-phase sleep_req / sleep_ack; wake as a level.
interface bsn_pm_if;

  logic sleep_req;  // sleeper asks to gate its clock (held until it has woken)
  logic sleep_ack;  // transmitter has nothing in flight toward the sleeper and holds its flits
  logic wake;  // transmitter has a flit waiting for the sleeper

  modport rtr(output sleep_req, input sleep_ack, input wake);

  modport nbr(input sleep_req, output sleep_ack, output wake);

  modport mon(input sleep_req, input sleep_ack, input wake);

endinterface
