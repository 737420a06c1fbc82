// bsn_qos_tb_test_qos_ovr: AxQOS override. Sets that override the read direction only, the
// write direction only, both with different values, and none, with random initiator AxQOS:
// every request on dn carries ovr_qos where its direction overrides and its own AxQOS where not
// (model); the other fields are unchanged.
class bsn_qos_tb_test_qos_ovr extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "qos_ovr");
  endfunction

  task body();
    qos_cfg_t s;
    for (int i = 0; i < 8; i++) begin
      bit rd_en;
      bit wr_en;
      rd_en = i[0];
      wr_en = i[1];
      s = env.set_of(
          env.dir_set(
              0, 0, 0, 0, rd_en, 4'($urandom)
          ),
          env.dir_set(
              i[2], 16'h0800, 16'h0400, 0, wr_en, 4'($urandom))
      );
      env.drv.commit_wait(s);
      env.gen(1'b0, 150);
      env.gen(1'b1, 150);
      env.quiesce();
    end
  endtask
endclass
