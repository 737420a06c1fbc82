// bsn_tb_clk_if: the clock and the reset of one testbench agent's domain.
// Function: gives a class-based agent the clock it samples and drives on and the reset of its
// domain. rst is active high and changes only right after a rising edge of clk, so an agent sees
// it like a synchronous reset. rst_in is the domain's reset input as the design receives it
// (active high, asynchronous to clk: rst follows it one rising edge later); a harness that does
// not drive it leaves it unknown, and only an agent asked to act at the release reads it.
// Latency: none. Handshakes: none.
interface bsn_tb_clk_if;
  logic clk;
  logic rst;
  logic rst_in;
endinterface
