// bsn_rob_tb_port_base: access to every port of one bsn_rob, independent of its parameters, so
// that the testbench classes need no width parameter. sample() reads the values of the cycle
// before the current clock edge; put_* drive the next cycle's values with non-blocking
// assignments (fields other than the valids are don't-care while their valid is low).
virtual class bsn_rob_tb_port_base;
  pure virtual task wait_clk();
  pure virtual function void sample (output rob_smp_t s);
  pure virtual function void put_rst(bit rst);
  pure virtual function void put_alloc(bit req, bit write, int unsigned id, int unsigned stream,
                                       int unsigned len, bit last, bit decerr, int unsigned bcnt);
  pure virtual function void put_lerr(bit valid, int unsigned slot);
  pure virtual function void put_flit(bit valid, flit_type_e ftype, vc_t vc, data_t data,
                                      side_t side);
  pure virtual function void put_ready(bit rready, bit bready);
endclass
