// Binds the QoS regulator checker into every bsn_qos_regulator. Included in a build through
// dv/assert/bsn_qos_chk.f. The checker's agent_rst_in_n is the reset input of the regulator's
// (the initiator's) clock domain before its synchronizer: in a build of a shipped top
// (BSN_NOC_BINDS) the one that bsn_noc_rst_in (bound into bsn_noc) gives for the initiator index
// of the enclosing initiator tile (g_ini.I, reached upward); in a unit bench, which drives
// agent_rst directly, tied to 1, so that the checks follow agent_rst alone.
bind bsn_qos_regulator bsn_qos_chk #(
    .ID_W       (ID_W),
    .ADDR_W     (ADDR_W),
    .TOK_W      (TOK_W),
    .OUTST_CNT_W(OUTST_CNT_W)
) u_qos_chk (
    .agent_clk     (agent_clk),
    .agent_rst     (agent_rst),
`ifdef BSN_NOC_BINDS
    .agent_rst_in_n(bsn_noc.u_rst_in.ini_rst_in_n[g_ini.I]),
`else
    .agent_rst_in_n(1'b1),
`endif
    .u_arvalid     (up.arvalid),
    .u_arready     (up.arready),
    .u_arid        (up.arid),
    .u_araddr      (up.araddr),
    .u_arlen       (up.arlen),
    .u_arsize      (up.arsize),
    .u_arburst     (up.arburst),
    .u_arqos       (up.arqos),
    .u_awvalid     (up.awvalid),
    .u_awready     (up.awready),
    .u_awid        (up.awid),
    .u_awaddr      (up.awaddr),
    .u_awlen       (up.awlen),
    .u_awsize      (up.awsize),
    .u_awburst     (up.awburst),
    .u_awqos       (up.awqos),
    .u_wvalid      (up.wvalid),
    .u_wready      (up.wready),
    .u_wlast       (up.wlast),
    .d_arvalid     (dn.arvalid),
    .d_arready     (dn.arready),
    .d_arid        (dn.arid),
    .d_araddr      (dn.araddr),
    .d_arlen       (dn.arlen),
    .d_arsize      (dn.arsize),
    .d_arburst     (dn.arburst),
    .d_arqos       (dn.arqos),
    .d_awvalid     (dn.awvalid),
    .d_awready     (dn.awready),
    .d_awid        (dn.awid),
    .d_awaddr      (dn.awaddr),
    .d_awlen       (dn.awlen),
    .d_awsize      (dn.awsize),
    .d_awburst     (dn.awburst),
    .d_awqos       (dn.awqos),
    .act           (act),
    .pending       (pending),
    .apply         (apply),
    .clear         (cmd_clear),
    .ar_raised     (raised[0]),
    .aw_raised     (raised[1]),
    .rd_hs_q       (hs_q[0]),
    .rd_hs_bytes_q (hs_bytes_q[0]),
    .wr_hs_q       (hs_q[1]),
    .wr_hs_bytes_q (hs_bytes_q[1]),
    .rd_tok_q      (tok_q[0]),
    .wr_tok_q      (tok_q[1]),
    .rd_outst      (outst_cnt[0]),
    .wr_outst      (outst_cnt[1]),
    .cnt           (snap.cnt)
);
