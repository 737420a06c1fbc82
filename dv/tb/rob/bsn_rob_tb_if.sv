// bsn_rob_tb_if: testbench side of one bsn_rob: clock, reset, the allocation request of the
// request-side driver (alloc_valid = alloc_req && free_valid, as an initiator NI takes the
// offered slot), and the AXI R and B channels of the unit.
// Latency: none. Handshakes: AXI R and B valid/ready.
interface bsn_rob_tb_if #(
    parameter int unsigned FLIT_W = 128,
    parameter int unsigned ID_W   = 8
) (
    input logic clk
);
  logic              rst;
  logic              alloc_req;  // the driver wants to allocate the offered slot
  // AXI R
  logic [  ID_W-1:0] rid;
  logic [FLIT_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;
  // AXI B
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              bready;
endinterface
