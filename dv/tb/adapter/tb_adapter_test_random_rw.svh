// Test random_rw: random reads and writes of every burst type, size, alignment and cacheability,
// several IDs, moderate random valid/ready on both sides, out-of-order and interleaved responses.
class tb_adapter_test_random_rw extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn = 1500;
  endfunction

  virtual function void check();
    require(env.n_writes > 0 && env.n_writes < env.n_launched, "reads and writes");
    require(env.n_fixed > 0 && env.n_wrap > 0 && env.n_narrow > 0, "FIXED, WRAP, narrow bursts");
    require(env.n_excl > 0, "exclusive accesses");
  endfunction
endclass
