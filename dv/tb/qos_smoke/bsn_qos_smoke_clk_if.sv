// bsn_qos_smoke_clk_if: clocks and resets of the QoS regulator bring-up test, shared by its
// classes through a virtual interface.
interface bsn_qos_smoke_clk_if;
  logic agent_clk;
  logic agent_rst;
  logic apb_clk;
  logic apb_rst;
endinterface
