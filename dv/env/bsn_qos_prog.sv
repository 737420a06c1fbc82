// bsn_qos_prog: programs the QoS regulators over the APB agent and tells the model.
// Function: writes one initiator's setting set to its shadow registers (register block at
// 0x100 + 0x40 * i, names of the register map), commits it, records the set with
// the time of the commit write's completing apb_clk edge in the model's accounting
// (bsn_qos_acct), and waits until QOS_COMMIT shows it applied (PENDING clear, EPOCH advanced).
// It measures each initiator's agent_clk period for the accounting and reads the counters.
// Every PSLVERR, and a commit not applied within its poll budget, is an error.
class bsn_qos_prog;
  // Register offsets inside one regulator's block, the block base and stride, and fields: the
  // register map (bsn_regs_pkg, generated from the register description).
  localparam bit [11:0] QOS_BASE = bsn_regs_pkg::REG_QOS_BASE;
  localparam bit [11:0] QOS_STRIDE = bsn_regs_pkg::REG_QOS_STRIDE;
  localparam bit [11:0] QOS_CTRL = bsn_regs_pkg::REG_QOS_CTRL;
  localparam bit [11:0] QOS_RD_RATE = bsn_regs_pkg::REG_QOS_RD_RATE;
  localparam bit [11:0] QOS_RD_DEPTH = bsn_regs_pkg::REG_QOS_RD_DEPTH;
  localparam bit [11:0] QOS_WR_RATE = bsn_regs_pkg::REG_QOS_WR_RATE;
  localparam bit [11:0] QOS_WR_DEPTH = bsn_regs_pkg::REG_QOS_WR_DEPTH;
  localparam bit [11:0] QOS_OUTST = bsn_regs_pkg::REG_QOS_OUTST;
  localparam bit [11:0] QOS_URG = bsn_regs_pkg::REG_QOS_URG;
  localparam bit [11:0] QOS_COMMIT = bsn_regs_pkg::REG_QOS_COMMIT;
  localparam bit [11:0] QOS_STATUS = bsn_regs_pkg::REG_QOS_STATUS;
  localparam bit [11:0] QOS_RD_BYTES = bsn_regs_pkg::REG_QOS_RD_BYTES;
  localparam bit [11:0] QOS_WR_BYTES = bsn_regs_pkg::REG_QOS_WR_BYTES;
  localparam bit [11:0] QOS_RD_STALL = bsn_regs_pkg::REG_QOS_RD_STALL;
  localparam bit [11:0] QOS_WR_STALL = bsn_regs_pkg::REG_QOS_WR_STALL;
  localparam int unsigned CTRL_RD_EN = bsn_regs_pkg::QOS_CTRL_RD_EN_LSB;
  localparam int unsigned CTRL_WR_EN = bsn_regs_pkg::QOS_CTRL_WR_EN_LSB;
  localparam int unsigned OUTST_RD_LSB = bsn_regs_pkg::QOS_OUTST_RD_MAX_LSB;
  localparam int unsigned OUTST_WR_LSB = bsn_regs_pkg::QOS_OUTST_WR_MAX_LSB;
  localparam int unsigned COMMIT_COMMIT = bsn_regs_pkg::QOS_COMMIT_COMMIT_LSB;
  localparam int unsigned COMMIT_PENDING = bsn_regs_pkg::QOS_COMMIT_PENDING_LSB;
  localparam int unsigned COMMIT_EPOCH_LSB = bsn_regs_pkg::QOS_COMMIT_EPOCH_LSB;
  localparam int unsigned COMMIT_EPOCH_W = bsn_regs_pkg::QOS_COMMIT_EPOCH_W;

  string                  name                                           = "qos_prog";
  bsn_apb_agent           apb;
  bsn_qos_acct            acct;
  int unsigned            epoch[int];  // commits written per initiator
  bsn_qos_acct::qos_set_t cur[int];  // last committed set per initiator
  int unsigned            n_errs;

  function new(bsn_apb_agent apb, bsn_qos_acct acct);
    this.apb  = apb;
    this.acct = acct;
  endfunction

  function bit [11:0] reg_addr(int unsigned ini, bit [11:0] ofs);
    return QOS_BASE + QOS_STRIDE * 12'(ini) + ofs;
  endfunction

  // A set: bucket per direction (enable, rate 8.8, depth) and outstanding limits.
  static function bsn_qos_acct::qos_set_t make_set(
      bit rd_en, int unsigned rd_rate_fx, int unsigned rd_depth, bit wr_en, int unsigned wr_rate_fx,
      int unsigned wr_depth, int unsigned rd_max, int unsigned wr_max);
    bsn_qos_acct::qos_set_t s;
    s.t_commit  = 0;
    s.en        = '{rd_en, wr_en};
    s.rate_fx   = '{rd_rate_fx, wr_rate_fx};
    s.depth     = '{rd_depth, wr_depth};
    s.max_outst = '{rd_max, wr_max};
    return s;
  endfunction

  protected task wr(int unsigned ini, bit [11:0] ofs, bit [31:0] d);
    bit e;
    apb.write(reg_addr(ini, ofs), d, e);
    if (e) begin
      n_errs++;
      bsn_tb_log::error(name, $sformatf(
                        "initiator %0d: PSLVERR on the write of QoS register +0x%02h", ini, ofs));
    end
  endtask

  task rd(int unsigned ini, bit [11:0] ofs, output bit [31:0] d);
    bit e;
    apb.read(reg_addr(ini, ofs), d, e);
    if (e) begin
      n_errs++;
      bsn_tb_log::error(name, $sformatf(
                        "initiator %0d: PSLVERR on the read of QoS register +0x%02h", ini, ofs));
    end
  endtask

  // Shadow registers of set s, then the commit; the model learns the set with the commit time.
  task program_set(int unsigned ini, bsn_qos_acct::qos_set_t s);
    wr_shadow(ini, s);
    commit(ini, s);
  endtask

  task wr_shadow(int unsigned ini, bsn_qos_acct::qos_set_t s);
    bit [31:0] ctrl = 32'(s.en[0]) << CTRL_RD_EN | 32'(s.en[1]) << CTRL_WR_EN;
    wr(ini, QOS_CTRL, ctrl);
    wr(ini, QOS_RD_RATE, 32'(s.rate_fx[0] & 16'hffff));
    wr(ini, QOS_RD_DEPTH, 32'(s.depth[0] & 16'hffff));
    wr(ini, QOS_WR_RATE, 32'(s.rate_fx[1] & 16'hffff));
    wr(ini, QOS_WR_DEPTH, 32'(s.depth[1] & 16'hffff));
    wr(ini, QOS_OUTST,
       32'(s.max_outst[0] & 8'hff) << OUTST_RD_LSB | 32'(s.max_outst[1] & 8'hff) << OUTST_WR_LSB);
    wr(ini, QOS_URG, 32'h0);
  endtask

  task commit(int unsigned ini, bsn_qos_acct::qos_set_t s);
    wr(ini, QOS_COMMIT, 32'(1) << COMMIT_COMMIT);
    s.t_commit = $time;
    acct.add_set(ini, s);
    cur[ini]   = s;
    epoch[ini] = epoch.exists(ini) ? epoch[ini] + 1 : 1;
    bsn_tb_log::info(name, $sformatf(
                     "initiator %0d: commit %0d: read %0d rate %0d/256 depth %0d, write %0d %s",
                     ini,
                     epoch[ini],
                     s.en[0],
                     s.rate_fx[0],
                     s.depth[0],
                     s.en[1],
                     $sformatf(
                         "rate %0d/256 depth %0d, outstanding %0d/%0d",
                         s.rate_fx[1],
                         s.depth[1],
                         s.max_outst[0],
                         s.max_outst[1]
                     )
                     ));
  endtask

  // Poll QOS_COMMIT until the last commit of ini shows applied; returns 1 when it did.
  task wait_applied(int unsigned ini, output bit ok, input int unsigned max_polls = 200);
    bit          [31:0] d;
    int unsigned        exp = epoch.exists(ini) ? epoch[ini] % (1 << COMMIT_EPOCH_W) : 0;
    ok = 1'b0;
    for (int unsigned p = 0; p < max_polls && !ok; p++) begin
      rd(ini, QOS_COMMIT, d);
      if (!d[COMMIT_PENDING] && d[COMMIT_EPOCH_LSB+:COMMIT_EPOCH_W] == exp) ok = 1'b1;
    end
    if (!ok) begin
      n_errs++;
      bsn_tb_log::error(name, $sformatf(
                        "initiator %0d: commit %0d not applied after %0d polls (QOS_COMMIT %08h)",
                        ini,
                        exp,
                        max_polls,
                        d
                        ));
    end
  endtask

  // Period of an agent clock in ps, from two rising edges.
  static task measure_period(bsn_clk_vif_t cif, output longint p);
    longint t0;
    @(posedge cif.clk);
    t0 = $time;
    @(posedge cif.clk);
    p = $time - t0;
  endtask

  task measure_periods(bsn_clk_vif_t cifs[]);
    foreach (cifs[i]) begin
      longint p;
      measure_period(cifs[i], p);
      acct.period_ps[i] = p;
    end
  endtask
endclass
