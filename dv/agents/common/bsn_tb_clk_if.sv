// bsn_tb_clk_if: the clock and the reset of one testbench agent's domain.
// Function: gives a class-based agent the clock it samples and drives on and the reset of its
// domain. rst is active high and changes only right after a rising edge of clk, so an agent sees
// it like a synchronous reset.
// Latency: none. Handshakes: none.
interface bsn_tb_clk_if;
  logic clk;
  logic rst;
endinterface
