Integration guide
=================

This guide lists what an SoC integrator connects: the two shipped tops, their ports, clocks and
resets, and the configuration parameters. Both tops are thin wrappers of ``bsn_noc`` that fix a
configuration package; all their ports are flat (packed arrays indexed by port).

Tops
----

==========================  =======================================  ==========================
Top                         Configuration package                    Mesh
==========================  =======================================  ==========================
``bsn_server_mesh_top``     ``bsn_cfg_server_mesh_pkg``              4 x 4, 128-bit flits
``bsn_edge_pair_top``       ``bsn_cfg_edge_pair_pkg``                2 x 2, 64-bit flits
==========================  =======================================  ==========================

Clocks and resets
-----------------

``noc_clk`` / ``noc_rst_n``
  Routers, network interfaces, reorder buffers, target ports (625 MHz at the reference flow).
``agent_clk[NUM_AGENT_CLKS]`` / ``agent_rst_n[NUM_AGENT_CLKS]``
  One per asynchronous initiator (400 MHz at the reference flow); initiator ``i`` uses entry
  ``AGENT_CLK_IDX[i]`` of the configuration package. A synchronous initiator runs on ``noc_clk``.
``apb_clk`` / ``presetn``
  Register block (100 MHz at the reference flow).

Every reset input is active low and may be asserted asynchronously; each is synchronized into its
domain by ``bsn_rst_sync`` and all flops use synchronous reset, so each clock must run while its
reset is asserted. Assert all resets together for at least 8 cycles of the slowest clock.

Ports
-----

Initiator ports (AXI4 subordinates toward the agents), index = initiator index. Data is carried
in ``MAX_AXI_W`` = 128-bit lanes; a narrower port uses the low ``axi_width`` bits of its entry
(and the low strobes); the upper lanes of a narrow port are ignored on input and driven to zero on
output.

=======================================================  ====  ===============================
Port                                                     Dir   Width per initiator
=======================================================  ====  ===============================
``ini_awid, ini_arid``                                   in    ``AXI_ID_W``
``ini_awaddr, ini_araddr``                               in    40
``ini_awlen, ini_arlen``                                 in    8
``ini_awsize, ini_arsize``                               in    3
``ini_awburst, ini_arburst``                             in    2
``ini_awlock, ini_arlock``                               in    1
``ini_awcache, ini_arcache``                             in    4
``ini_awprot, ini_arprot``                               in    3
``ini_awqos, ini_arqos``                                 in    4
``ini_awvalid, ini_arvalid``                             in    1
``ini_awready, ini_arready``                             out   1
``ini_wdata``                                            in    128
``ini_wstrb``                                            in    16
``ini_wlast, ini_wvalid``                                in    1
``ini_wready``                                           out   1
``ini_bid``                                              out   ``AXI_ID_W``
``ini_bresp``                                            out   2
``ini_bvalid``                                           out   1
``ini_bready``                                           in    1
``ini_rid``                                              out   ``AXI_ID_W``
``ini_rdata``                                            out   128
``ini_rresp``                                            out   2
``ini_rlast, ini_rvalid``                                out   1
``ini_rready``                                           in    1
=======================================================  ====  ===============================

Target ports (AXI4 managers toward memories), index = target index, on ``noc_clk`` at ``FLIT_W``:
the same signal set with prefix ``tgt_`` and directions reversed, IDs ``TGT_ID_W`` wide, data
``FLIT_W`` wide, strobes ``FLIT_W/8``.

APB4 (``apb_clk``): ``psel, penable, pwrite, paddr[11:0], pwdata[31:0], pstrb[3:0], pprot[2:0]``
in; ``prdata[31:0], pready, pslverr`` out. Interrupt: ``irq`` out, level, active high, synchronous
to ``apb_clk``.

Configuration parameters
------------------------

Each configuration package defines: ``MESH_X, MESH_Y, NUM_NODES, FLIT_W, VC_DEPTH, NUM_INI,
NUM_TGT, NUM_MEM, ROB_ENTRIES, ID_TRK_ENTRIES, AXI_ID_W, TGT_ID_W, TGT_TRK_ENTRIES,
TGT_HI_RESERVED, SA_AGE_BOUND, NUM_REGIONS, NUM_AGENT_CLKS``, the node table ``NODE_TABLE``
(per node: NI kind, agent AXI width, synchronous or not, initiator or target index), the index maps
``INI_NODES, TGT_NODES, MEM_NODES, AGENT_CLK_IDX`` and the address map ``REGION_TABLE``. ``bsn_noc``
takes all of them as parameters and checks them at elaboration (``bsn_cfg_check``).
