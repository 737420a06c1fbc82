// bsn_axi_if: one AXI4 port with all five channels (AW, W, B, AR, R), parameterized widths.
// Function: the signal bundle between an agent, the QoS regulator, the width and clock adapter,
// the initiator NI, and between a target NI and its subordinate. Signal names and meanings follow
// the AMBA AXI4 specification, with AWATOP of AXI5 atomics (zero for an ordinary write);
// AxREGION and the USER signals are not carried. WPOISON and RPOISON follow AMBA AXI5 (Poison):
// one bit per 64 data bits, at least one; a set bit marks the data of its 64-bit granule (or of
// the whole narrower beat) as corrupt.
// Handshakes: every channel transfers when VALID and READY are both high; VALID must not wait for
// READY, and once high stays high with stable payload until the transfer.
// Latency: none (interface only). The clock of the port is that of the modules connected to it.
interface bsn_axi_if #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W   = 8
);
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned POISON_W = bsn_ras_pkg::grans(DATA_W);

  // Write address channel
  logic [    ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [         3:0] awqos;
  logic [         5:0] awatop;  // AXI5 atomic operation, zero: not atomic
  logic                awvalid;
  logic                awready;
  // Write data channel
  logic [  DATA_W-1:0] wdata;
  logic [  STRB_W-1:0] wstrb;
  logic [POISON_W-1:0] wpoison;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  // Write response channel
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  // Read address channel
  logic [    ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [         3:0] arqos;
  logic                arvalid;
  logic                arready;
  // Read data channel
  logic [    ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic [POISON_W-1:0] rpoison;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  // Manager: drives addresses and write data, takes responses.
  modport mgr(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output awqos,
      output awatop,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wpoison,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arqos,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rpoison,
      input rlast,
      input rvalid,
      output rready
  );

  // Subordinate: takes addresses and write data, drives responses.
  modport sub(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awqos,
      input awatop,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wpoison,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arqos,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rpoison,
      output rlast,
      output rvalid,
      input rready
  );

  // Monitor: observes everything.
  modport mon(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awqos,
      input awatop,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wpoison,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arqos,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rpoison,
      input rlast,
      input rvalid,
      input rready
  );

endinterface
