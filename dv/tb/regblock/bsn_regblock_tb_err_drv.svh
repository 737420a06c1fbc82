// bsn_regblock_tb_err_drv: decode-error event source on noc_clk, as the initiator NIs drive
// decerr_valid (one-cycle pulses) and decerr_info. send() drives one cycle's events; called
// again at the edge that sampled the previous cycle, it drives back-to-back cycles. Lanes without
// an event carry random data, which the unit must ignore. The event of initiator i carries i in
// its initiator field. The model takes the events at the edge where the unit samples them; a
// cycle sampled in reset is not passed on.
class bsn_regblock_tb_err_drv;
  virtual bsn_regblock_tb_if vif;
  bsn_regblock_tb_cfg        cfg;
  bsn_regblock_tb_model      model;
  longint                    last_sample_time = -1;
  longint                    n_events         = 0;
  longint                    n_cycles         = 0;

  function new(virtual bsn_regblock_tb_if vif, bsn_regblock_tb_cfg cfg,
               bsn_regblock_tb_model model);
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
  endfunction

  function void drive_idle();
    decerr_event_t garbage;
    vif.decerr_valid <= '0;
    for (int i = 0; i < MAX_INI; i++) begin
      garbage = rand_event($urandom_range(MAX_INI - 1, 0));
      vif.decerr_info[i] <= garbage;
    end
  endfunction

  function ini_vec_t all_ini();
    return ini_vec_t'((longint'(1) << cfg.num_ini) - 1);
  endfunction

  // Random events of one cycle: one initiator, or with multi_pct percent a random subset.
  function ini_vec_t rand_vec(int unsigned multi_pct);
    ini_vec_t v;
    if (chance(multi_pct)) begin
      v = ini_vec_t'($urandom) & all_ini();
      if (v == 0) v[$urandom_range(cfg.num_ini-1, 0)] = 1'b1;
    end else begin
      v                                   = '0;
      v[$urandom_range(cfg.num_ini-1, 0)] = 1'b1;
    end
    return v;
  endfunction

  static function void rand_infos(ref ev_info_t info);
    for (int i = 0; i < MAX_INI; i++) info[i] = rand_event(i);
  endfunction

  // Returns the time of the sampling edge, or -1 if it was in reset.
  task send(ini_vec_t vec, const ref ev_info_t info, output longint t_sample);
    decerr_event_t garbage;
    if ($time != last_sample_time) @(posedge vif.noc_clk);
    vec &= all_ini();
    vif.decerr_valid <= vec;
    for (int i = 0; i < MAX_INI; i++) begin
      garbage = rand_event($urandom_range(MAX_INI - 1, 0));
      vif.decerr_info[i] <= vec[i] ? info[i] : garbage;
    end
    @(posedge vif.noc_clk);
    last_sample_time = $time;
    t_sample         = -1;
    if (vif.noc_rst === 1'b0 && !model.in_reset) begin
      model.noc_events(vec, info);
      n_events += $countones(vec);
      n_cycles++;
      t_sample = $time;
    end
    drive_idle();
  endtask

  // One event of initiator ini with random fields.
  task send_one(int unsigned ini, output decerr_event_t e, output longint t_sample);
    ini_vec_t vec;
    ev_info_t info;
    rand_infos(info);
    vec      = '0;
    vec[ini] = 1'b1;
    e        = info[ini];
    send(vec, info, t_sample);
  endtask

  // n cycles without events; a send() right after starts at once.
  task idle_cycles(int unsigned n);
    repeat (n) @(posedge vif.noc_clk);
    last_sample_time = $time;
  endtask

  // A stream of n cycles, each with events with pct percent, random initiators.
  task stream(int unsigned n, int unsigned pct, int unsigned multi_pct);
    ini_vec_t vec;
    ev_info_t info;
    longint   t;
    for (int c = 0; c < n; c++) begin
      if (chance(pct)) begin
        vec = rand_vec(multi_pct);
        rand_infos(info);
        send(vec, info, t);
      end else begin
        idle_cycles(1);
      end
    end
  endtask
endclass
