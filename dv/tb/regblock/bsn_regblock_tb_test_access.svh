// Test access: RW registers take the bytes of every PSTRB pattern and read back with reserved
// bits zero; RO registers ignore writes of any data under every PSTRB pattern; the W1C
// registers, with an error held in the log, ignore writes of 0, writes to their read-only fields
// and writes whose PSTRB leaves out the byte of the W1C field, and clear with a 1 in it; then a
// random mix of reads and writes over the whole map against the model. PPROT and the idle gaps
// are random on every transfer.
class bsn_regblock_tb_test_access extends bsn_regblock_tb_test;
  int unsigned n_random = 1500;

  function new(bsn_regblock_tb_env env);
    super.new(env, "access");
  endfunction

  // PSTRB lanes that cover the bits of m.
  static function logic [3:0] lanes(logic [31:0] m);
    logic [3:0] s;
    for (int b = 0; b < 4; b++) s[b] = |m[8*b+:8];
    return s;
  endfunction

  task rw_all_strobes();
    foreach (env.map.regs[i]) begin
      bsn_regblock_tb_reg r;
      r = env.map.regs[i];
      if (r.access != ACC_RW) continue;
      for (int s = 0; s < 16; s++) begin
        for (int k = 0; k < 2; k++) begin
          env.write_reg(r.name, (k == 0) ? ~env.model.rw_val[r.name] : $urandom, 4'(s));
          env.check_reg(r.name, $sformatf("RW %s after a write with PSTRB %b", r.name, 4'(s)));
        end
      end
      env.write_reg(r.name, '1);
      env.check_reg(r.name, $sformatf("RW %s after writing all ones", r.name));
      env.write_reg(r.name, '0);
      env.check_reg(r.name, $sformatf("RW %s after writing zero", r.name));
    end
  endtask

  task ro_all_strobes(string ctx);
    foreach (env.map.regs[i]) begin
      bsn_regblock_tb_reg r;
      r = env.map.regs[i];
      if (r.access != ACC_RO) continue;
      for (int s = 0; s < 16; s++) begin
        string msg;
        env.write_reg(r.name, (s % 2 == 0) ? '1 : $urandom, 4'(s));
        msg = $sformatf("RO %s %s after a write with PSTRB %b", r.name, ctx, 4'(s));
        env.check_reg(r.name, msg);
      end
    end
  endtask

  // Writes to a W1C register that must change nothing: W1C field 0, read-only fields all ones,
  // every PSTRB; W1C field 1 with PSTRB leaving out its byte.
  task w1c_no_effect(string name, string w1c_field);
    bsn_regblock_tb_reg        r;
    logic               [31:0] fm;
    r  = env.map.get(name);
    fm = r.field_mask(w1c_field);
    for (int s = 0; s < 16; s++) begin
      env.write_reg(name, ~fm, 4'(s));
      env.check_all_regs($sformatf("%s written with %s = 0, PSTRB %b", name, w1c_field, 4'(s)));
      if ((strb_mask(4'(s)) & fm) == 0) begin
        env.write_reg(name, '1, 4'(s));
        env.check_all_regs($sformatf("%s written with ones, PSTRB %b", name, 4'(s)));
      end
    end
  endtask

  task random_mix();
    for (int n = 0; n < n_random; n++) begin
      bsn_regblock_tb_reg            r;
      bsn_regblock_tb_apb_txn        t;
      logic                   [31:0] exp;
      r = env.map.regs[$urandom_range(env.map.regs.size()-1, 0)];
      t = new(1'($urandom), 12'(r.offset), $urandom, 4'($urandom));
      env.access(t);
      if (!t.write && env.model.expect_read(t.addr, exp) && t.rdata !== exp) begin
        tb_error({"random mix: ", r.diff_str(t.rdata, exp)});
      end
    end
  endtask

  virtual task body();
    decerr_event_t e;
    longint        t;
    rw_all_strobes();
    ro_all_strobes("with the log empty");
    // Hold an error so that the W1C and log registers read non-zero.
    env.set_irq_enable(1'b1);
    env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, t);
    env.settle();
    env.align_apb();
    env.check_all_regs("error held");
    ro_all_strobes("with an error held");
    w1c_no_effect("ERR_STATUS", "VALID");
    w1c_no_effect("IRQ_STATUS", "DECERR");
    // Clear both with a 1 in the W1C field and random other bytes enabled.
    env.write_reg("ERR_STATUS", '1, 4'($urandom) | lanes(
                  env.map.get("ERR_STATUS").field_mask("VALID")));
    env.settle();
    env.align_apb();
    env.check_all_regs("ERR_STATUS cleared");
    env.write_reg("IRQ_STATUS", '1, 4'($urandom) | lanes(
                  env.map.get("IRQ_STATUS").field_mask("DECERR")));
    env.check_all_regs("IRQ_STATUS cleared");
    env.check_irq("IRQ_STATUS cleared");
    random_mix();
  endtask
endclass
