// bsn_apb_driver: APB4 manager driver on a virtual bsn_apb_if.
// Function: one transfer at a time: setup phase (PSEL high, PENABLE low), then access phase
// (PENABLE high) until PREADY, where it takes PRDATA and PSLVERR; random idle cycles between
// transfers. Timing: drives with nonblocking assignments at the rising edge of apb_clk and
// samples PREADY before the edge. The AMBA APB protocol specification, version 2.0, chapter
// "Transfers", gives the sequence.
class bsn_apb_driver;
  string        name;
  bsn_apb_vif_t vif;
  bsn_clk_vif_t cif;
  int unsigned  idle_max = 3;
  int unsigned  timeout  = 1000;  // access-phase cycles before PREADY is declared missing

  function new(string name, bsn_apb_vif_t vif, bsn_clk_vif_t cif);
    this.name = name;
    this.vif  = vif;
    this.cif  = cif;
  endfunction

  task idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  task xfer(bsn_apb_txn t);
    int unsigned n;
    repeat ($urandom_range(idle_max)) @(posedge cif.clk);
    while (cif.rst) @(posedge cif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= t.write;
    vif.paddr   <= t.addr;
    vif.pwdata  <= t.write ? t.wdata : 32'h0;
    vif.pstrb   <= t.strb;
    vif.pprot   <= t.prot;
    @(posedge cif.clk);
    vif.penable <= 1'b1;
    n = 0;
    do begin
      @(posedge cif.clk);
      n++;
      if (n > timeout) begin
        bsn_tb_log::error(name, $sformatf("no PREADY in %0d cycles: %s", timeout, t.sprint()));
        break;
      end
    end while (!vif.pready);
    t.wait_states = n - 1;
    t.rdata       = vif.prdata;
    t.slverr      = vif.pslverr;
    idle();
  endtask
endclass
