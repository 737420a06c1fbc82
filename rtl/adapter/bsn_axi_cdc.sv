// AXI clock crossing: the five channels of one AXI4 port from agent_clk to noc_clk.
//
// Function: SYNC = 0: one gray-pointer asynchronous FIFO (bsn_async_fifo, FIFO_DEPTH entries,
// SYNC_STAGES synchronizer stages) per channel, each entry the whole payload of its channel; AW,
// W and AR are written on agent_clk and read on noc_clk, B and R the other way. SYNC = 1: the two
// clocks are one, and every signal passes as a wire.
// Latency: SYNC = 0: up to one write-clock cycle plus SYNC_STAGES + 2 read-clock cycles per
// channel; SYNC = 1: none. Full rate on the slower clock with FIFO_DEPTH = 8 at any clock ratio
// (with SYNC_STAGES = 2 the pointer round trip is at most four cycles of each clock).
// Handshakes: valid/ready on both sides; with SYNC = 0 every ready and valid is a flop output
// of its FIFO. Channels are independent: no channel waits for another.
// Reset: SYNC = 0 needs agent_rst and noc_rst asserted together (each synchronous to its
// clock) for at least four cycles of the slower clock.
module bsn_axi_cdc #(
    parameter int unsigned DATA_W      = 128,
    parameter int unsigned ID_W        = 8,
    parameter bit          SYNC        = 1'b0,
    parameter int unsigned FIFO_DEPTH  = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Agent side
    input logic          agent_clk,
    input logic          agent_rst,
          bsn_axi_if.sub agent,
    // NoC side
    input logic          noc_clk,
    input logic          noc_rst,
          bsn_axi_if.mgr noc
);
  import bsn_pkg::*;

  localparam int unsigned StrbW = DATA_W / 8;
  localparam int unsigned PoisonW = bsn_ras_pkg::grans(DATA_W);
  localparam int unsigned SyncStages = SYNC_STAGES;

  typedef struct packed {
    logic [ID_W-1:0] id;
    addr_t           addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic            lock;
    logic [3:0]      cache;
    logic [2:0]      prot;
    logic [3:0]      qos;
  } req_t;

  typedef struct packed {
    logic [PoisonW-1:0] poison;
    logic [DATA_W-1:0]  data;
    logic [StrbW-1:0]   strb;
    logic               last;
  } w_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
  } b_t;

  typedef struct packed {
    logic [PoisonW-1:0] poison;
    logic [ID_W-1:0]    id;
    logic [DATA_W-1:0]  data;
    logic [1:0]         resp;
    logic               last;
  } r_t;

  if (SYNC) begin : g_sync
    // One clock: wires only, so the synchronous zero-load latency budget holds.
    logic unused_clk_rst;
    assign unused_clk_rst = ^{agent_clk, agent_rst, noc_clk, noc_rst};

    assign noc.awid       = agent.awid;
    assign noc.awaddr     = agent.awaddr;
    assign noc.awlen      = agent.awlen;
    assign noc.awsize     = agent.awsize;
    assign noc.awburst    = agent.awburst;
    assign noc.awlock     = agent.awlock;
    assign noc.awcache    = agent.awcache;
    assign noc.awprot     = agent.awprot;
    assign noc.awqos      = agent.awqos;
    assign noc.awatop     = agent.awatop;
    assign noc.awvalid    = agent.awvalid;
    assign agent.awready  = noc.awready;
    assign noc.wdata      = agent.wdata;
    assign noc.wstrb      = agent.wstrb;
    assign noc.wpoison    = agent.wpoison;
    assign noc.wlast      = agent.wlast;
    assign noc.wvalid     = agent.wvalid;
    assign agent.wready   = noc.wready;
    assign agent.bid      = noc.bid;
    assign agent.bresp    = noc.bresp;
    assign agent.bvalid   = noc.bvalid;
    assign noc.bready     = agent.bready;
    assign noc.arid       = agent.arid;
    assign noc.araddr     = agent.araddr;
    assign noc.arlen      = agent.arlen;
    assign noc.arsize     = agent.arsize;
    assign noc.arburst    = agent.arburst;
    assign noc.arlock     = agent.arlock;
    assign noc.arcache    = agent.arcache;
    assign noc.arprot     = agent.arprot;
    assign noc.arqos      = agent.arqos;
    assign noc.arvalid    = agent.arvalid;
    assign agent.arready  = noc.arready;
    assign agent.rid      = noc.rid;
    assign agent.rdata    = noc.rdata;
    assign agent.rresp    = noc.rresp;
    assign agent.rpoison  = noc.rpoison;
    assign agent.rlast    = noc.rlast;
    assign agent.rvalid   = noc.rvalid;
    assign noc.rready     = agent.rready;
  end else begin : g_async
    if ((FIFO_DEPTH < 4) || ((FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0)) begin : g_bad_depth
      $error("bsn_axi_cdc: FIFO_DEPTH must be a power of two and at least 4");
    end

    req_t       aw_out;
    logic [5:0] aw_atop_out;  // AWATOP travels with the AW request
    req_t       ar_out;
    w_t         w_out;
    b_t         b_out;
    r_t         r_out;

    bsn_async_fifo #(
        .WIDTH      (6 + $bits(req_t)),
        .DEPTH      (FIFO_DEPTH),
        .SYNC_STAGES(SyncStages)
    ) u_aw_fifo (
        .wr_clk(agent_clk),
        .wr_rst(agent_rst),
        .wr_valid(agent.awvalid),
        .wr_ready(agent.awready),
        .wr_data({
          agent.awatop,
          req_t
'{
              id: agent.awid,
              addr: agent.awaddr,
              len: agent.awlen,
              size: agent.awsize,
              burst: agent.awburst,
              lock: agent.awlock,
              cache: agent.awcache,
              prot: agent.awprot,
              qos: agent.awqos
          }
        }),
        .rd_clk(noc_clk),
        .rd_rst(noc_rst),
        .rd_valid(noc.awvalid),
        .rd_ready(noc.awready),
        .rd_data({aw_atop_out, aw_out})
    );

    assign noc.awid    = aw_out.id;
    assign noc.awaddr  = aw_out.addr;
    assign noc.awlen   = aw_out.len;
    assign noc.awsize  = aw_out.size;
    assign noc.awburst = aw_out.burst;
    assign noc.awlock  = aw_out.lock;
    assign noc.awcache = aw_out.cache;
    assign noc.awprot  = aw_out.prot;
    assign noc.awqos   = aw_out.qos;
    assign noc.awatop  = aw_atop_out;

    bsn_async_fifo #(
        .WIDTH      ($bits(w_t)),
        .DEPTH      (FIFO_DEPTH),
        .SYNC_STAGES(SyncStages)
    ) u_w_fifo (
        .wr_clk(agent_clk),
        .wr_rst(agent_rst),
        .wr_valid(agent.wvalid),
        .wr_ready(agent.wready),
        .wr_data(w_t
'{poison: agent.wpoison, data: agent.wdata, strb: agent.wstrb, last: agent.wlast}
        ),
        .rd_clk(noc_clk),
        .rd_rst(noc_rst),
        .rd_valid(noc.wvalid),
        .rd_ready(noc.wready),
        .rd_data(w_out)
    );

    assign noc.wdata   = w_out.data;
    assign noc.wstrb   = w_out.strb;
    assign noc.wpoison = w_out.poison;
    assign noc.wlast   = w_out.last;

    bsn_async_fifo #(
        .WIDTH      ($bits(b_t)),
        .DEPTH      (FIFO_DEPTH),
        .SYNC_STAGES(SyncStages)
    ) u_b_fifo (
        .wr_clk  (noc_clk),
        .wr_rst  (noc_rst),
        .wr_valid(noc.bvalid),
        .wr_ready(noc.bready),
        .wr_data (b_t'{id: noc.bid, resp: noc.bresp}),
        .rd_clk  (agent_clk),
        .rd_rst  (agent_rst),
        .rd_valid(agent.bvalid),
        .rd_ready(agent.bready),
        .rd_data (b_out)
    );

    assign agent.bid   = b_out.id;
    assign agent.bresp = b_out.resp;

    bsn_async_fifo #(
        .WIDTH      ($bits(req_t)),
        .DEPTH      (FIFO_DEPTH),
        .SYNC_STAGES(SyncStages)
    ) u_ar_fifo (
        .wr_clk(agent_clk),
        .wr_rst(agent_rst),
        .wr_valid(agent.arvalid),
        .wr_ready(agent.arready),
        .wr_data(req_t
'{
            id: agent.arid,
            addr: agent.araddr,
            len: agent.arlen,
            size: agent.arsize,
            burst: agent.arburst,
            lock: agent.arlock,
            cache: agent.arcache,
            prot: agent.arprot,
            qos: agent.arqos
        }
        ),
        .rd_clk(noc_clk),
        .rd_rst(noc_rst),
        .rd_valid(noc.arvalid),
        .rd_ready(noc.arready),
        .rd_data(ar_out)
    );

    assign noc.arid    = ar_out.id;
    assign noc.araddr  = ar_out.addr;
    assign noc.arlen   = ar_out.len;
    assign noc.arsize  = ar_out.size;
    assign noc.arburst = ar_out.burst;
    assign noc.arlock  = ar_out.lock;
    assign noc.arcache = ar_out.cache;
    assign noc.arprot  = ar_out.prot;
    assign noc.arqos   = ar_out.qos;

    bsn_async_fifo #(
        .WIDTH      ($bits(r_t)),
        .DEPTH      (FIFO_DEPTH),
        .SYNC_STAGES(SyncStages)
    ) u_r_fifo (
        .wr_clk(noc_clk),
        .wr_rst(noc_rst),
        .wr_valid(noc.rvalid),
        .wr_ready(noc.rready),
        .wr_data(r_t
'{poison: noc.rpoison, id: noc.rid, data: noc.rdata, resp: noc.rresp, last: noc.rlast}
        ),
        .rd_clk(agent_clk),
        .rd_rst(agent_rst),
        .rd_valid(agent.rvalid),
        .rd_ready(agent.rready),
        .rd_data(r_out)
    );

    assign agent.rid     = r_out.id;
    assign agent.rdata   = r_out.data;
    assign agent.rresp   = r_out.resp;
    assign agent.rpoison = r_out.poison;
    // RLAST gated with RVALID: the output register carries no reset, RLAST is known from reset.
    assign agent.rlast   = r_out.last && agent.rvalid;
  end

endmodule
