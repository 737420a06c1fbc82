// Clock and reset of one side of the adapter testbench, for the class-based components.
// clk and rst are driven by the top; rst_req (agent side only) asks the top for a reset of both
// domains, which it asserts together on each clock and holds while rst_req is high.
interface tb_adapter_clk_if;
  logic clk;  // domain clock
  logic rst;  // domain reset, synchronous to clk, active high
  logic rst_req;  // reset request from the test (agent-side instance)
endinterface
