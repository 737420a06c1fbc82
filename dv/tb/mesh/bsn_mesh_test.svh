// bsn_mesh_test: base of the mesh tests; run() is the test body, started after reset.
virtual class bsn_mesh_test;
  bsn_mesh_env env;

  function new(bsn_mesh_env env);
    this.env = env;
  endfunction

  pure virtual task run();

  // Random traffic: n packets per node from cfg, all queued at once.
  function void queue_random(int unsigned n, bsn_link_pkt_cfg cfg);
    for (int unsigned s = 0; s < env.num_nodes(); s++) begin
      for (int unsigned k = 0; k < n; k++) env.drv[s].push(env.rand_pkt(s, cfg));
    end
  endfunction

  // Receiver backpressure of one phase: 0 none, 1 light, 2 heavy.
  function void set_backpressure(int unsigned ph);
    foreach (env.rcv[d]) begin
      case (ph)
        0: begin
          env.rcv[d].set_delay(0, 0);
          env.rcv[d].set_stall(0, 1);
        end
        1: begin
          env.rcv[d].set_delay(0, $urandom_range(4));
          env.rcv[d].set_stall(4, 10);
        end
        default: begin
          env.rcv[d].set_delay($urandom_range(2), $urandom_range(10, 3));
          env.rcv[d].set_stall(12, 30);
        end
      endcase
    end
  endfunction
endclass
