// Test ras_inj: the error-injection register toward the NIs (error-protection document, error
// injection; registers document, RAS_INJ).
// - one APB write of NODE, KIND, GRAN and ARM together, each field different from the last
//   write's: exactly one ras_inj_arm pulse on noc_clk within the crossing bound, and in its cycle
//   ras_inj_node, ras_inj_kind and ras_inj_gran already show the values of that write;
// - a write of the fields without ARM gives no pulse (the outputs follow the fields);
// - DONE: reads 0 after an ARM, 1 once the NI's done pulse (driven here) has crossed, and 0
//   again after the next ARM.
class bsn_regblock_tb_test_ras_inj extends bsn_regblock_tb_test;
  int unsigned n_arm = 24;

  function new(bsn_regblock_tb_env env, string name = "ras_inj");
    super.new(env, name);
  endfunction

  function logic [31:0] inj_word(int unsigned node, int unsigned kind, int unsigned gran, bit arm);
    return (32'(node) << bsn_regs_pkg::RAS_INJ_NODE_LSB) |
        (32'(kind) << bsn_regs_pkg::RAS_INJ_KIND_LSB) |
        (32'(gran) << bsn_regs_pkg::RAS_INJ_GRAN_LSB) |
        (32'(arm) << bsn_regs_pkg::RAS_INJ_ARM_LSB);
  endfunction

  // Write the word, then count the arm pulses on noc_clk for a bound of both crossings and check
  // the fields in the cycle of the first one.
  task arm_once(int unsigned node, int unsigned kind, int unsigned gran, bit arm, string ctx);
    longint      tw;
    longint      bound;
    int unsigned pulses = 0;
    bound = cfg.bound_ps(8, 12);
    env.write_addr(12'(bsn_regs_pkg::REG_RAS_INJ), inj_word(node, kind, gran, arm), 4'hf, tw);
    while ($time - tw < 2 * bound) begin
      @(posedge env.vif.noc_clk);
      if (env.vif.ras_inj_arm === 1'b1) begin
        pulses++;
        if (pulses == 1 && (env.vif.ras_inj_node !== node_id_t'(node) ||
            env.vif.ras_inj_kind !== 2'(kind) || env.vif.ras_inj_gran !== 1'(gran)))
          tb_error($sformatf(
                   "%s: ARM with node %0d kind %0d gran %0d, written node %0d kind %0d gran %0d",
                   ctx,
                   env.vif.ras_inj_node,
                   env.vif.ras_inj_kind,
                   env.vif.ras_inj_gran,
                   node,
                   kind,
                   gran
                   ));
      end
    end
    env.align_apb();
    if (pulses != int'(arm))
      tb_error($sformatf("%s: %0d ARM pulses, expected %0d", ctx, pulses, int'(arm)));
  endtask

  task read_done(output bit done);
    logic [31:0] d;
    logic        e;
    env.read_addr(12'(bsn_regs_pkg::REG_RAS_INJ), d, e);
    done = d[bsn_regs_pkg::RAS_INJ_DONE_LSB];
  endtask

  virtual task body();
    int unsigned node = 0;
    int unsigned kind = 0;
    int unsigned gran = 0;
    int unsigned nodes = 1 << $bits(node_id_t);
    bit          done;
    for (int unsigned n = 0; n < n_arm; n++) begin
      node = (node + 1 + $urandom_range(nodes - 2)) % nodes;
      kind = (kind + 1 + $urandom_range(1)) % 3;
      gran = 1 - gran;
      arm_once(node, kind, gran, 1'b1, $sformatf("ARM %0d", n));
      read_done(done);
      if (done) tb_error($sformatf("ARM %0d: DONE reads 1 before any done pulse", n));
    end
    // Fields without ARM: no pulse.
    arm_once((node + 1) % nodes, (kind + 1) % 3, 1 - gran, 1'b0, "fields without ARM");
    // DONE follows the NI's done pulse and the next ARM clears it.
    @(posedge env.vif.noc_clk);
    env.vif.ras_inj_done <= 1'b1;
    @(posedge env.vif.noc_clk);
    env.vif.ras_inj_done <= 1'b0;
    env.align_apb();
    env.wait_apb(8);
    read_done(done);
    if (!done) tb_error("DONE reads 0 after the done pulse");
    arm_once(node, kind, gran, 1'b1, "ARM after DONE");
    read_done(done);
    if (done) tb_error("DONE reads 1 after a new ARM");
  endtask
endclass
