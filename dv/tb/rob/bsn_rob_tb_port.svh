// bsn_rob_tb_port: bsn_rob_tb_port_base on the virtual interfaces of one bsn_rob instance.
class bsn_rob_tb_port #(
    int unsigned ENTRIES = 64,
    int unsigned FLIT_W  = 128,
    int unsigned ID_W    = 8,
    int unsigned STREAMS = 16
) extends bsn_rob_tb_port_base;
  virtual bsn_rob_if #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) slot_vif;
  virtual bsn_link_if #(.FLIT_W(FLIT_W)) net_vif;
  virtual bsn_rob_tb_if #(
      .FLIT_W(FLIT_W),
      .ID_W  (ID_W)
  ) tb_vif;

  function new(
  virtual bsn_rob_if #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) slot_vif,
               virtual bsn_link_if #(.FLIT_W(FLIT_W)) net_vif,
               virtual bsn_rob_tb_if #(
                   .FLIT_W(FLIT_W),
                   .ID_W  (ID_W)
               ) tb_vif);
    this.slot_vif = slot_vif;
    this.net_vif  = net_vif;
    this.tb_vif   = tb_vif;
  endfunction

  virtual task wait_clk();
    @(posedge tb_vif.clk);
  endtask

  virtual function void sample (output rob_smp_t s);
    s.rst             = tb_vif.rst;
    s.free_valid      = slot_vif.free_valid;
    s.free_slot       = int'(slot_vif.free_slot);
    s.free_gen        = slot_vif.free_gen;
    s.alloc_req       = tb_vif.alloc_req;
    s.alloc_valid     = slot_vif.alloc_valid;
    s.lerr_valid      = slot_vif.lerr_valid;
    s.lerr_slot       = int'(slot_vif.lerr_slot);
    s.retire_r_valid  = slot_vif.retire_r_valid;
    s.retire_r_stream = int'(slot_vif.retire_r_stream);
    s.retire_b_valid  = slot_vif.retire_b_valid;
    s.retire_b_stream = int'(slot_vif.retire_b_stream);
    s.in_valid        = net_vif.valid;
    s.in_ftype        = net_vif.ftype;
    s.in_vc           = net_vif.vc;
    s.in_data         = data_t'(net_vif.data);
    s.in_side         = side_t'(net_vif.side);
    s.crd_valid       = net_vif.crd_valid;
    s.crd_vc          = net_vif.crd_vc;
    s.rid             = int'(tb_vif.rid);
    s.rdata           = data_t'(tb_vif.rdata);
    s.rresp           = tb_vif.rresp;
    s.rlast           = tb_vif.rlast;
    s.rvalid          = tb_vif.rvalid;
    s.rready          = tb_vif.rready;
    s.bid             = int'(tb_vif.bid);
    s.bresp           = tb_vif.bresp;
    s.bvalid          = tb_vif.bvalid;
    s.bready          = tb_vif.bready;
  endfunction

  virtual function void put_rst(bit rst);
    tb_vif.rst <= rst;
  endfunction

  virtual function void put_alloc(bit req, bit write, int unsigned id, int unsigned stream,
                                  int unsigned len, bit last, bit decerr, int unsigned bcnt);
    tb_vif.alloc_req      <= req;
    slot_vif.alloc_write  <= write;
    slot_vif.alloc_id     <= ID_W'(id);
    slot_vif.alloc_stream <= $bits(slot_vif.alloc_stream)'(stream);
    slot_vif.alloc_len    <= PKT_LEN_W'(len);
    slot_vif.alloc_last   <= last;
    slot_vif.alloc_decerr <= decerr;
    slot_vif.alloc_slverr <= 1'b0;  // local errors of this bench are decode errors
    slot_vif.alloc_bcnt   <= 5'(bcnt);
  endfunction

  virtual function void put_lerr(bit valid, int unsigned slot);
    slot_vif.lerr_valid <= valid;
    slot_vif.lerr_slot  <= $bits(slot_vif.lerr_slot)'(slot);
  endfunction

  virtual function void put_flit(bit valid, flit_type_e ftype, vc_t vc, data_t data, side_t side);
    net_vif.valid <= valid;
    net_vif.ftype <= ftype;
    net_vif.vc    <= vc;
    net_vif.data  <= data[FLIT_W-1:0];
    net_vif.side  <= side[FLIT_W/8-1:0];
  endfunction

  virtual function void put_ready(bit rready, bit bready);
    tb_vif.rready <= rready;
    tb_vif.bready <= bready;
  endfunction
endclass
