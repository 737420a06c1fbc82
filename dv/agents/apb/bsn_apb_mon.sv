// bsn_apb_mon: passive APB4 monitor.
// Function: samples at the rising edge of apb_clk, checks the transfer sequence (PENABLE only
// after a setup phase, control and write data stable through the access phase, no X on PSEL,
// PENABLE and, in the completing cycle, PREADY and PSLVERR) and records every completed transfer.
class bsn_apb_mon;
  string               name;
  bsn_apb_vif_t        vif;
  bsn_clk_vif_t        cif;
  bsn_apb_txn          seen       [$];
  protected bit        reset_seen;
  protected bit        in_setup;
  protected bit        in_access;
  protected bit [47:0] ctl;

  function new(string name, bsn_apb_vif_t vif, bsn_clk_vif_t cif);
    this.name = name;
    this.vif  = vif;
    this.cif  = cif;
  endfunction

  task run();
    forever begin
      @(posedge cif.clk);
      sample ();
    end
  endtask

  protected function bit [47:0] ctl_now();
    return {vif.pwrite, vif.paddr, vif.pwdata, vif.pstrb};
  endfunction

  function void sample ();
    bsn_apb_txn t;
    if (cif.rst === 1'b1) begin
      reset_seen = 1;
      in_setup   = 0;
      in_access  = 0;
      return;
    end
    if (!reset_seen) return;
    if ($isunknown({vif.psel, vif.penable})) bsn_tb_log::error(name, "X on PSEL or PENABLE");
    if (vif.penable && !(in_setup || in_access))
      bsn_tb_log::error(name, "PENABLE without a setup phase");
    if ((in_setup || in_access) && vif.psel && ctl_now() != ctl)
      bsn_tb_log::error(name, "control or write data changed during the transfer");
    if (in_setup && !(vif.psel && vif.penable))
      bsn_tb_log::error(name, "setup phase not followed by an access phase");
    if (vif.psel && vif.penable && $isunknown(vif.pready))
      bsn_tb_log::error(name, "X on PREADY in the access phase");
    if (vif.psel && vif.penable && vif.pready) begin
      if ($isunknown(vif.pslverr)) bsn_tb_log::error(name, "X on PSLVERR");
      t        = new();
      t.write  = vif.pwrite;
      t.addr   = vif.paddr;
      t.wdata  = vif.pwdata;
      t.strb   = vif.pstrb;
      t.rdata  = vif.prdata;
      t.slverr = vif.pslverr;
      seen.push_back(t);
      in_setup  = 0;
      in_access = 0;
    end else if (vif.psel && vif.penable) begin
      in_setup  = 0;
      in_access = 1;
    end else if (vif.psel) begin
      in_setup  = 1;
      in_access = 0;
      ctl       = ctl_now();
    end else begin
      in_setup  = 0;
      in_access = 0;
    end
  endfunction
endclass
