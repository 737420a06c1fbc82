// Binds the reset-input map and the adapter checkers of a shipped top into bsn_noc. Included in
// a build of a shipped top through dv/assert/bsn_noc_chk.f, with BSN_NOC_BINDS defined.
bind bsn_noc bsn_noc_rst_in #(
    .MESH_X        (MESH_X),
    .MESH_Y        (MESH_Y),
    .NUM_INI       (NUM_INI),
    .NUM_AGENT_CLKS(NUM_AGENT_CLKS),
    .NODE_TABLE    (NODE_TABLE),
    .INI_NODES     (INI_NODES),
    .AGENT_CLK_IDX (AGENT_CLK_IDX),
    .NUM_INV       (NUM_INV),
    .INV_NODES     (INV_NODES)
) u_rst_in (
    .noc_rst_n  (noc_rst_n),
    .agent_rst_n(agent_rst_n)
);

bind bsn_noc bsn_noc_adapter_chk #(
    .MESH_X    (MESH_X),
    .MESH_Y    (MESH_Y),
    .FLIT_W    (FLIT_W),
    .AXI_ID_W  (AXI_ID_W),
    .NUM_INI   (NUM_INI),
    .NODE_TABLE(NODE_TABLE),
    .NUM_INV   (NUM_INV),
    .INV_NODES (INV_NODES),
    .INV_ID_W  (InvIdW)
) u_adapter_chk ();
