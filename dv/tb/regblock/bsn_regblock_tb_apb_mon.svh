// bsn_regblock_tb_apb_mon: monitor of the APB port and the irq output on apb_clk, on in every
// test. Per completed transfer (PSEL, PENABLE and PREADY high): PSLVERR set exactly for offsets
// outside the map, reads or writes, and for the FAULT_MAP writes the model refuses; a mapped
// write is passed to the model at this edge; an unmapped write is not (it must have no effect).
// Wait states (registers document): none, except in a write of 1 to ERR_STATUS.VALID or
// RAS_LOG.VALID (a log clear), which waits 7 to 11 apb_clk cycles at the rated clocks and at most
// cfg.clr_wait_apb / clr_wait_noc periods at any other. Per cycle out of reset: irq known, irq
// low while every IRQ_ENABLE bit is 0, and on a
// read of IRQ_STATUS irq equals the OR of the bits read that are enabled. irq is sampled at the
// same edge as the read data, against the model state before this edge's write, so a lag of
// irq behind IRQ_STATUS or IRQ_ENABLE fails. The time of the first edge that sees irq high
// after arm_irq() is kept for the tests.
class bsn_regblock_tb_apb_mon;
  virtual bsn_apb_if         apb;
  virtual bsn_regblock_tb_if vif;
  bsn_regblock_tb_reg_map    map;
  bsn_regblock_tb_model      model;
  bsn_regblock_tb_cfg        cfg;
  // wait states of the access phase in progress, and their range over the log clears
  int unsigned               n_wait          = 0;
  int unsigned               clr_wait_min    = '1;
  int unsigned               clr_wait_max    = 0;
  int unsigned               n_clr_writes    = 0;
  // statistics
  int unsigned               n_reads         = 0;
  int unsigned               n_writes        = 0;
  int unsigned               n_slverr        = 0;
  int unsigned               n_unmapped_wr   = 0;
  longint                    irq_high_cycles = 0;
  // irq observation for the tests
  longint                    irq_first_high;
  bit                        irq_prev;

  function new(virtual bsn_apb_if apb, virtual bsn_regblock_tb_if vif, bsn_regblock_tb_reg_map map,
               bsn_regblock_tb_model model, bsn_regblock_tb_cfg cfg);
    this.cfg       = cfg;
    this.apb       = apb;
    this.vif       = vif;
    this.map       = map;
    this.model     = model;
    irq_first_high = NEVER;
    irq_prev       = 1'b0;
  endfunction

  function void arm_irq();
    irq_first_high = NEVER;
  endfunction

  // A write of 1, with its strobe, to the VALID bit of ERR_STATUS or RAS_LOG.
  function bit is_log_clear();
    bsn_regblock_tb_reg        r;
    logic               [31:0] ones;
    if (apb.pwrite !== 1'b1) return 1'b0;
    r = map.at(apb.paddr);
    if (r == null || (r.name != "ERR_STATUS" && r.name != "RAS_LOG")) return 1'b0;
    for (int b = 0; b < 4; b++) ones[8*b+:8] = apb.pstrb[b] ? apb.pwdata[8*b+:8] : 8'h00;
    return (ones & r.field_mask("VALID")) != 0;
  endfunction

  // Wait states of one completed log clear against the registers document.
  function void check_clear_wait(int unsigned ws);
    bit rated;
    n_clr_writes++;
    if (ws < clr_wait_min) clr_wait_min = ws;
    if (ws > clr_wait_max) clr_wait_max = ws;
    rated = (cfg.apb_period() == 10000) && (cfg.noc_period() == 1600);
    if (rated && (ws < 7 || ws > 11)) begin
      tb_error($sformatf("log clear at %h with %0d wait states: 7 to 11 expected", apb.paddr, ws),
               "clr_wait");
    end
    if (longint'(ws) * cfg.apb_period() > cfg.bound_ps(cfg.clr_wait_apb, cfg.clr_wait_noc)) begin
      tb_error($sformatf(
               "log clear at %h with %0d wait states (%s)", apb.paddr, ws, cfg.clocks_str()),
               "clr_wait");
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.apb_clk);
      observe();
    end
  endtask

  function void observe();
    logic                     irq;
    logic                     mapped;
    logic                     refused;
    logic               [2:0] en_now;
    bsn_regblock_tb_reg       r;
    irq = vif.irq;
    if (vif.apb_rst !== 1'b0 || model.in_reset) begin
      irq_prev = 1'b0;
      n_wait   = 0;
      return;
    end
    en_now = model.irq_enable();
    // irq output
    if ($isunknown(irq)) tb_error("irq unknown out of reset", "irq_x");
    else begin
      if (irq) begin
        irq_high_cycles++;
        if (irq_first_high == NEVER) irq_first_high = $time;
        if (en_now == 0 && !model.fault_irq_en() && !model.mcast_irq_en())
          tb_error("irq high while every IRQ_ENABLE bit is 0", "irq_en");
      end
      irq_prev = irq;
    end
    if (apb.psel !== 1'b1 || apb.penable !== 1'b1) begin
      n_wait = 0;
      return;
    end
    if (apb.pready !== 1'b1) begin
      if (apb.pready !== 1'b0 || !is_log_clear()) begin
        tb_error($sformatf(
                 "PREADY %b in the access phase of %s %h: zero wait states expected",
                 apb.pready,
                 pick(
                     apb.pwrite, "write", "read"
                 ),
                 apb.paddr
                 ), "pready");
      end
      n_wait++;
      return;
    end
    if (is_log_clear()) check_clear_wait(n_wait);
    n_wait  = 0;
    // one completed transfer
    mapped  = map.is_mapped(apb.paddr);
    refused = apb.pwrite && model.fault_refuse(apb.paddr, apb.pwdata, apb.pstrb);
    if (apb.pslverr !== (!mapped || refused)) begin
      tb_error($sformatf(
               "PSLVERR %b on %s of %s offset %h",
               apb.pslverr,
               pick(
                   apb.pwrite, "write", "read"
               ),
               pick(
                   mapped, "mapped", "unmapped"
               ),
               apb.paddr
               ), "pslverr");
    end
    if (apb.pslverr === 1'b1) n_slverr++;
    if (apb.pwrite) begin
      n_writes++;
      if (mapped) model.apb_write(apb.paddr, apb.pwdata, apb.pstrb, $time);
      else n_unmapped_wr++;
    end else begin
      n_reads++;
      r = map.at(apb.paddr);
      if (r != null && r.name == "IRQ_STATUS" && !$isunknown(irq)) begin
        logic [2:0] st;
        st = {
          r.get(apb.prdata, "QOS_URG") != 0,
          r.get(apb.prdata, "QOS_SAT") != 0,
          r.get(apb.prdata, "DECERR") != 0
        };
        if (irq !== (((st & en_now) != 0) || (r.get(
                apb.prdata, "FAULT"
            ) != 0 && model.fault_irq_en()) || (r.get(
                apb.prdata, "MCAST_ERR"
            ) != 0 && model.mcast_irq_en()))) begin
          tb_error($sformatf("irq %b while IRQ_STATUS reads %h with IRQ_ENABLE set", irq, apb.prdata
                   ), "irq_status");
        end
      end
    end
  endfunction
endclass
