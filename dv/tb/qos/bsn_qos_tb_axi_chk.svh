// bsn_qos_tb_axi_chk: AXI4 handshake rules on one side of the regulator (up or dn), agent_clk.
// Function: on all five channels, a VALID that was high without READY stays high in the next
// cycle with the same payload; VALID and READY are known (not X) outside reset. Checks start at
// the first cycle after a reset; a reset cycle ends every pending transfer.
// Timing: samples at the rising edge (values before the edge).
class bsn_qos_tb_axi_chk;
  string                        name;
  qos_axi_vif_t                 vif;
  virtual bsn_qos_tb_if         tif;
  int unsigned                  data_w;
  protected bit                 started;
  protected bit                 pend    [AXI_CHAN_NUM];
  protected logic       [159:0] pay     [AXI_CHAN_NUM];
  longint unsigned              n_hs    [AXI_CHAN_NUM];

  function new(string name, qos_axi_vif_t vif, virtual bsn_qos_tb_if tif, int unsigned data_w);
    this.name   = name;
    this.vif    = vif;
    this.tif    = tif;
    this.data_w = data_w;
  endfunction

  protected function logic [DATA_W_MAX-1:0] dmask(logic [DATA_W_MAX-1:0] d);
    if (data_w >= DATA_W_MAX) return d;
    return d & ((DATA_W_MAX'(1) << data_w) - 1);
  endfunction

  protected function logic [STRB_W_MAX-1:0] smask(logic [STRB_W_MAX-1:0] s);
    if (data_w >= DATA_W_MAX) return s;
    return s & ((STRB_W_MAX'(1) << (data_w / 8)) - 1);
  endfunction

  protected function void sample (output logic v[AXI_CHAN_NUM], output logic r[AXI_CHAN_NUM],
                                  output logic [159:0] p[AXI_CHAN_NUM]);
    v[CH_AW] = vif.awvalid;
    r[CH_AW] = vif.awready;
    p[CH_AW] = 160'({
      vif.awid,
      vif.awaddr,
      vif.awlen,
      vif.awsize,
      vif.awburst,
      vif.awlock,
      vif.awcache,
      vif.awprot,
      vif.awqos
    });
    v[CH_W] = vif.wvalid;
    r[CH_W] = vif.wready;
    p[CH_W] = 160'({dmask(vif.wdata), smask(vif.wstrb), vif.wlast});
    v[CH_B] = vif.bvalid;
    r[CH_B] = vif.bready;
    p[CH_B] = 160'({vif.bid, vif.bresp});
    v[CH_AR] = vif.arvalid;
    r[CH_AR] = vif.arready;
    p[CH_AR] = 160'({
      vif.arid,
      vif.araddr,
      vif.arlen,
      vif.arsize,
      vif.arburst,
      vif.arlock,
      vif.arcache,
      vif.arprot,
      vif.arqos
    });
    v[CH_R] = vif.rvalid;
    r[CH_R] = vif.rready;
    p[CH_R] = 160'({vif.rid, dmask(vif.rdata), vif.rresp, vif.rlast});
  endfunction

  task run();
    logic         v[AXI_CHAN_NUM];
    logic         r[AXI_CHAN_NUM];
    logic [159:0] p[AXI_CHAN_NUM];
    forever begin
      @(posedge tif.agent_clk);
      if (tif.agent_rst !== 1'b0) begin
        started = 1'b0;
        foreach (pend[c]) pend[c] = 1'b0;
        continue;
      end
      sample (v, r, p);
      for (int c = 0; c < AXI_CHAN_NUM; c++) begin
        string ch;
        ch = chan_name(c);
        if ($isunknown(v[c]) || $isunknown(r[c])) begin
          tb_error($sformatf("%s %s: VALID %b READY %b not known", name, ch, v[c], r[c]), {
                   name, "_x"});
          continue;
        end
        if (pend[c]) begin
          if (!v[c])
            tb_error($sformatf("%s %s: VALID dropped before READY", name, ch), {name, "_drop"});
          else if (p[c] !== pay[c])
            tb_error($sformatf(
                     "%s %s: payload changed while VALID waited for READY: %h -> %h",
                     name,
                     ch,
                     pay[c],
                     p[c]
                     ), {name, "_stable"});
        end
        if (v[c] && $isunknown(p[c]))
          tb_error($sformatf("%s %s: payload not known while VALID", name, ch), {name, "_px"});
        pend[c] = v[c] && !r[c];
        pay[c]  = p[c];
        if (v[c] && r[c]) n_hs[c]++;
      end
      started = 1'b1;
    end
  endtask
endclass
