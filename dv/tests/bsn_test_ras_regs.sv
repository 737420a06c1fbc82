// ras_regs: register access of the error-protection block (0x500-0x5ff) and of the
// error-protection bits 3-7 of IRQ_STATUS and IRQ_ENABLE at the shipped top, from the register
// description read at time zero (sw/bsn_regs.tsv: "reg NAME OFFSET ACCESS DESCRIPTION" and
// "fld REG FIELD LSB WIDTH RESET DESCRIPTION [ACCESS]" lines, tab-separated, '#' comments).
// Checks, with no traffic: every register of the block reads its fields' reset values and zero
// in its reserved bits (a WO field reads zero); an RW register takes random values in its RW
// fields and keeps zero elsewhere, and gets its reset value back; an RO or W1C register is
// unchanged by a write of all ones to its RO bits (a W1C field of a clear log stays clear);
// every other word of the block answers PSLVERR (registers document: an offset not in the
// table). The injection register is written without ARM, so that nothing is injected; every RW
// register gets its reset value back.
class bsn_test_ras_regs extends bsn_test_ras_base;
  localparam string TABLE = "sw/bsn_regs.tsv";
  localparam int unsigned BLK_LO = 12'h500;
  localparam int unsigned BLK_HI = 12'h5ff;
  // Per register of the block: offset, access and the masks and reset value from its fields.
  string              r_name         [$];
  int unsigned        r_ofs          [$];
  string              r_acc          [$];
  bit          [31:0] r_rst          [$];
  bit          [31:0] r_rw           [$];  // bits of RW fields
  bit          [31:0] r_rd           [$];  // bits that read back a value (not WO, not reserved)
  int                 idx_of[string];

  function new(bsn_top_env env);
    super.new("ras_regs", env, 1);
  endfunction

  static function void split_tabs(string line, ref string cols[$]);
    int start = 0;
    cols.delete();
    for (int i = 0; i <= line.len(); i++)
    if (i == line.len() || line.getc(i) == 8'h09) begin
      cols.push_back((i > start) ? line.substr(start, i - 1) : "");
      start = i + 1;
    end
  endfunction

  static function int unsigned num(string s);
    if (s.len() > 2 && s.getc(0) == "0" && (s.getc(1) == "x" || s.getc(1) == "X"))
      return s.substr(2, s.len() - 1).atohex();
    return s.atoi();
  endfunction

  // The registers of the block from the description; 0 if it cannot be read.
  function bit load();
    int    fd = $fopen(TABLE, "r");
    string line;
    string cols                    [$];
    if (fd == 0) begin
      bsn_tb_log::error(name, $sformatf("cannot open the register description %s", TABLE));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      while (line.len() > 0 && (line.getc(
          line.len() - 1
      ) == 8'h0a || line.getc(
          line.len() - 1
      ) == 8'h0d))
      line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line.getc(0) == "#") continue;
      split_tabs(line, cols);
      if (cols[0] == "reg" && cols.size() >= 4 && num(
              cols[2]
          ) >= BLK_LO && num(
              cols[2]
          ) <= BLK_HI) begin
        idx_of[cols[1]] = r_name.size();
        r_name.push_back(cols[1]);
        r_ofs.push_back(num(cols[2]));
        r_acc.push_back(cols[3]);
        r_rst.push_back('0);
        r_rw.push_back('0);
        r_rd.push_back('0);
      end else if (cols[0] == "fld" && cols.size() >= 6 && idx_of.exists(cols[1])) begin
        int                 k = idx_of[cols[1]];
        int unsigned        lsb = num(cols[3]);
        int unsigned        w = num(cols[4]);
        bit          [31:0] m = ((w >= 32) ? 32'hffff_ffff : ((32'(1) << w) - 1)) << lsb;
        string              facc = (cols.size() >= 8) ? cols[7] : r_acc[k];
        if (facc == "WO") continue;
        r_rd[k] |= m;
        r_rst[k] |= (32'(num(cols[5])) << lsb) & m;
        if (facc == "RW") r_rw[k] |= m;
      end
    end
    $fclose(fd);
    if (r_name.size() == 0) begin
      bsn_tb_log::error(name, $sformatf("no register at %03h-%03h in %s", BLK_LO, BLK_HI, TABLE));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task check_reg(int k, bit [31:0] exp, string when);
    bit [31:0] d;
    rd(12'(r_ofs[k]), d);
    if (d != exp)
      bsn_tb_log::error(name, $sformatf(
                        "%s %s (%03h) reads %08h, expected %08h", when, r_name[k], r_ofs[k], d, exp
                        ));
  endtask

  virtual task body();
    bit mapped[int unsigned];
    if (!load()) return;
    // Reset values.
    foreach (r_name[k]) begin
      check_reg(k, r_rst[k], "at reset:");
      mapped[r_ofs[k]] = 1'b1;
    end
    // Writes.
    foreach (r_name[k]) begin
      if (r_acc[k] == "RW") begin
        for (int n = 0; n < 4; n++) begin
          bit [31:0] v = (n == 0) ? 32'hffff_ffff : (n == 1) ? 32'h0 : $urandom();
          // The injection register is never armed here.
          if (r_name[k] == "RAS_INJ") v &= ~(32'(1) << bsn_regs_pkg::RAS_INJ_ARM_LSB);
          wr(12'(r_ofs[k]), v);
          check_reg(k, v & r_rw[k] | r_rst[k] & r_rd[k] & ~r_rw[k], "after a write:");
        end
        wr(12'(r_ofs[k]), r_rst[k]);
        check_reg(k, r_rst[k], "after the reset value was written back:");
      end else begin
        // A W1C register with its log clear, or an RO one: a write of all ones changes nothing
        // that reads back (a W1C bit that is clear stays clear).
        wr(12'(r_ofs[k]), 32'hffff_ffff);
        check_reg(k, r_rst[k], "after a write of all ones:");
      end
    end
    // Unmapped words of the block.
    for (int unsigned a = BLK_LO; a <= BLK_HI; a += 4) begin
      bit [31:0] d;
      bit        e;
      if (mapped.exists(a)) continue;
      env.apb.read(12'(a), d, e);
      if (!e)
        bsn_tb_log::error(name, $sformatf("unmapped word %03h reads %08h without PSLVERR", a, d));
    end
    // Error-protection bits of the interrupt registers: enables 3-6 RW, status clear at reset.
    begin
      bit [31:0] d;
      bit [31:0] m = ras_irq_mask();
      rd(bsn_regs_pkg::REG_IRQ_STATUS, d);
      if ((d & (m | 32'h80)) != 0)
        bsn_tb_log::error(name, $sformatf("IRQ_STATUS %08h: error-protection bits set at reset", d
                          ));
      rd(bsn_regs_pkg::REG_IRQ_ENABLE, d);
      if ((d & (m | 32'h80)) != 0)
        bsn_tb_log::error(name, $sformatf("IRQ_ENABLE %08h: error-protection bits set at reset", d
                          ));
      wr(bsn_regs_pkg::REG_IRQ_ENABLE, m);
      rd(bsn_regs_pkg::REG_IRQ_ENABLE, d);
      if ((d & (m | 32'h80)) != m)
        bsn_tb_log::error(name, $sformatf("IRQ_ENABLE %08h after a write of %08h", d, m));
      noc_cycles(20);
      if (env.ctl_vif.irq !== 1'b0)
        bsn_tb_log::error(name, "irq high with every error-protection status bit clear");
      wr(bsn_regs_pkg::REG_IRQ_ENABLE, 32'h0);
    end
    // Traffic after the register accesses: nothing logged.
    begin
      bsn_top_traffic_seq        seqs[$];
      bit                 [31:0] d;
      all_traffic(8, seqs);
      foreach (seqs[i]) seqs[i].proto.excl_pct = 0;
      run_seqs(seqs);
      env.wait_idle();
      rd(bsn_regs_pkg::REG_RAS_LOG, d);
      if (d[bsn_regs_pkg::RAS_LOG_VALID_LSB])
        bsn_tb_log::error(name, $sformatf("RAS_LOG %08h after traffic", d));
    end
  endtask
endclass
