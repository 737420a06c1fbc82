// Test reset_values: every register of the map reads its reset value after reset, with ID,
// VERSION and CFG0 showing the unit parameters (ID.CONFIG = CONFIG_ID, CFG0 = MESH_X, MESH_Y,
// FLIT_W / 8, NUM_INI, NUM_TGT), irq low and tgt_lo_cap at the reset value of TGT_LO_CAP within
// its bound. Checked twice: after the first reset from random initial state, and after a second
// reset with every RW register written, an error logged and the interrupt raised.
class bsn_regblock_tb_test_reset_values extends bsn_regblock_tb_test;
  function new(bsn_regblock_tb_env env);
    super.new(env, "reset_values");
  endfunction

  // Reset value of a register from the specification alone.
  function logic [31:0] reset_of(bsn_regblock_tb_reg r);
    if (r.name == "ID" || r.name == "VERSION" || r.name == "CFG0") return env.model.static_value(r);
    return r.reset_value();
  endfunction

  task check_reset_state(string ctx);
    logic [31:0] data;
    logic        slverr;
    foreach (env.map.regs[i]) begin
      bsn_regblock_tb_reg r;
      r = env.map.regs[i];
      for (int k = 0; k < 2; k++) begin
        env.read_addr(12'(r.offset), data, slverr);
        if (data !== reset_of(r)) tb_error({ctx, ": ", r.diff_str(data, reset_of(r), "reset")});
      end
      if (r.name == "ID" || r.name == "VERSION" || r.name == "CFG0") begin
        tb_info($sformatf("%s: %s = %h (%s)", ctx, r.name, data, r.fields_str(data)));
      end
    end
    if (env.vif.irq !== 1'b0) tb_error($sformatf("%s: irq %b after reset", ctx, env.vif.irq));
    // tgt_lo_cap: the monitor checks it from the bound on; sample it once at the bound.
    while ($time < env.model.cap_valid_from) @(posedge env.vif.noc_clk);
    @(posedge env.vif.noc_clk);
    if (env.vif.tgt_lo_cap !== env.model.cap_value()) begin
      longint       dt;
      logic   [7:0] exp;
      dt  = $time - env.reset_release_time;
      exp = env.model.cap_value();
      tb_error($sformatf(
               "%s: tgt_lo_cap %h, %0d ps after reset, expected the reset value %h",
               ctx,
               env.vif.tgt_lo_cap,
               dt,
               exp
               ));
    end
    env.align_apb();
  endtask

  virtual task body();
    decerr_event_t e;
    longint        t;
    env.map.print();
    check_reset_state("after the first reset");
    // Change every RW register, log an error and raise the interrupt, then reset again.
    foreach (env.map.regs[i]) begin
      if (env.map.regs[i].access == ACC_RW) env.write_reg(env.map.regs[i].name, '1);
    end
    env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, t);
    env.settle();
    env.align_apb();
    env.check_all_regs("before the second reset");
    env.check_irq("before the second reset");
    env.reset();
    check_reset_state("after the second reset");
  endtask
endclass
