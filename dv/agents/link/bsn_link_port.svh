// bsn_link_port: bsn_link_port_base on a virtual bsn_link_if of flit width FLIT_W.
class bsn_link_port #(
    int unsigned FLIT_W = 128
) extends bsn_link_port_base;
  virtual bsn_link_if #(.FLIT_W(FLIT_W)) vif;

  function new(virtual bsn_link_if #(.FLIT_W(FLIT_W)) vif);
    this.vif = vif;
  endfunction

  virtual function int unsigned flit_w();
    return FLIT_W;
  endfunction

  virtual function void get_flit(output bit valid, output link_flit_t f);
    valid   = vif.valid;
    f.ftype = vif.ftype;
    f.vc    = vif.vc;
    f.data  = flit_data_t'(vif.data);
    f.side  = flit_side_t'(vif.side);
    f.cycle = tb_cycle - 1;
  endfunction

  virtual function void get_credit(output bit valid, output vc_t vc);
    valid = vif.crd_valid;
    vc    = vif.crd_vc;
  endfunction

  virtual function void put_flit(bit valid, link_flit_t f);
    vif.valid <= valid;
    vif.ftype <= f.ftype;
    vif.vc    <= f.vc;
    vif.data  <= f.data[FLIT_W-1:0];
    vif.side  <= f.side[FLIT_W/8-1:0];
  endfunction

  virtual function void put_credit(bit valid, vc_t vc);
    vif.crd_valid <= valid;
    vif.crd_vc    <= vc;
  endfunction
endclass
