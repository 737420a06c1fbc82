// bsn_top_cov: covergroups of the top-level test plan, sized by the configuration.
// Cover points: burst kind x size, lengths, exclusive, unaligned starts, bursts longer than the
// 16-beat packet limit (split), outstanding depth per ID, initiator x target (and unmapped),
// response codes per direction, backpressure per channel and side, packet types x VCs on the
// network-interface links; per initiator-target pair the direction x burst kind and a length
// class, per initiator the QoS class x direction; exclusive outcomes per initiator-target pair
// (the target's kind, target NI monitor or pass-through, is fixed per target); atomics by kind,
// operation, endianness, size, where they ran and response; AXI5 poison per granule at the
// initiator R and target W ports, poisoned and clean; multicast packets per router and branch
// count (1 to the most ports of a router) and port, copies per invalidation port (multicast and
// unrolled unicast), destination-set sizes (1 to NUM_INV) of the completed writes and their
// response, unrolled or not.
class bsn_top_cov #(
    int unsigned NUM_INI   = 12,
    int unsigned NUM_TGT   = 4,
    int unsigned NUM_NODES = 16,
    int unsigned NUM_INV   = 10,
    int unsigned MAX_BR    = 5
) extends bsn_top_cov_base;

  covergroup cg_burst with function sample (
      bit is_wr,
      bit [1:0] burst,
      bit [2:0] size,
      int unsigned beats,
      bit lock,
      bit unaligned,
      bit split
  );
    cp_dir: coverpoint is_wr {bins rd = {0}; bins wr = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_size: coverpoint size {
      bins b1 = {0}; bins b2 = {1}; bins b4 = {2}; bins b8 = {3}; bins b16 = {4};
    }
    cp_beats: coverpoint beats {
      bins one = {1};
      bins upto16 = {[2 : 16]};
      bins upto64 = {[17 : 64]};
      bins upto255 = {[65 : 255]};
      bins max256 = {256};
    }
    cp_lock: coverpoint lock {bins normal = {0}; bins exclusive = {1};}
    cp_unaligned: coverpoint unaligned {bins aligned = {0}; bins unaligned = {1};}
    cp_split: coverpoint split {bins whole = {0}; bins split = {1};}
    x_burst_size: cross cp_burst, cp_size;
    x_dir_burst: cross cp_dir, cp_burst;
    x_dir_split: cross cp_dir, cp_split;
    x_dir_lock: cross cp_dir, cp_lock;
  endgroup

  covergroup cg_order with function sample (bit is_wr, int unsigned depth);
    cp_dir: coverpoint is_wr {bins rd = {0}; bins wr = {1};}
    cp_depth: coverpoint depth {
      bins d1 = {1};
      bins d2 = {2};
      bins d3_4 = {[3 : 4]};
      bins d5_8 = {[5 : 8]};
      bins d9_16 = {[9 : 16]};
      bins d17_up = {[17 : $]};
    }
    x_dir_depth: cross cp_dir, cp_depth;
  endgroup

  covergroup cg_route with function sample (int ini, int tgt, bit is_wr);
    cp_ini: coverpoint ini {bins ini[] = {[0 : NUM_INI - 1]};}
    cp_tgt: coverpoint tgt {bins tgt[] = {[0 : NUM_TGT - 1]}; bins unmapped = {-1};}
    cp_dir: coverpoint is_wr {bins rd = {0}; bins wr = {1};}
    x_ini_tgt: cross cp_ini, cp_tgt;
    x_tgt_dir: cross cp_tgt, cp_dir;
  endgroup

  // Mapped transactions per initiator-target pair (pair = ini * NUM_TGT + tgt); QoS class is
  // AxQOS[3] (levels 2 and 3 form the high class).
  covergroup cg_pair with function sample (
      int unsigned pair,
      int unsigned ini,
      bit is_wr,
      bit [1:0] burst,
      int unsigned beats,
      bit qos_high
  );
    cp_pair: coverpoint pair {bins pair[] = {[0 : NUM_INI * NUM_TGT - 1]};}
    cp_ini: coverpoint ini {bins ini[] = {[0 : NUM_INI - 1]};}
    cp_dir: coverpoint is_wr {bins rd = {0}; bins wr = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint beats {bins one = {1}; bins upto16 = {[2 : 16]}; bins long_b = {[17 : 256]};}
    cp_qos: coverpoint qos_high {bins normal = {0}; bins high = {1};}
    x_pair_dir_burst: cross cp_pair, cp_dir, cp_burst;
    x_pair_len: cross cp_pair, cp_len;
    x_ini_qos_dir: cross cp_ini, cp_qos, cp_dir;
  endgroup

  covergroup cg_resp with function sample (bit is_wr, bit [1:0] resp);
    cp_dir: coverpoint is_wr {bins rd = {0}; bins wr = {1};}
    cp_resp: coverpoint resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_stall with function sample (bit tgt_side, int unsigned ch, int unsigned cycles);
    cp_side: coverpoint tgt_side {bins initiator = {0}; bins target = {1};}
    cp_ch: coverpoint ch {bins aw = {0}; bins w = {1}; bins b = {2}; bins ar = {3}; bins r = {4};}
    cp_len: coverpoint cycles {
      bins short_s = {[1 : 3]}; bins mid_s = {[4 : 31]}; bins long_s = {[32 : $]};
    }
    x_side_ch_len: cross cp_side, cp_ch, cp_len;
  endgroup

  // Packet kinds per link as one value each (crosses cannot exclude impossible pairs):
  // kind = (is_tgt * 2 + is_out) * 16 + pkt_type * 4 + vc.
  covergroup cg_flit with function sample (int unsigned kind, int unsigned flits);
    cp_kind: coverpoint kind {
      bins ini_out_rd_req_normal = {16 + 0 + 0};
      bins ini_out_rd_req_high = {16 + 0 + 1};
      bins ini_out_wr_req_normal = {16 + 4 + 0};
      bins ini_out_wr_req_high = {16 + 4 + 1};
      bins ini_in_rd_rsp_escape = {0 + 8 + 2};
      bins ini_in_rd_rsp_adaptive = {0 + 8 + 3};
      bins ini_in_wr_rsp_escape = {0 + 12 + 2};
      bins ini_in_wr_rsp_adaptive = {0 + 12 + 3};
      bins tgt_in_rd_req_normal = {32 + 0 + 0};
      bins tgt_in_rd_req_high = {32 + 0 + 1};
      bins tgt_in_wr_req_normal = {32 + 4 + 0};
      bins tgt_in_wr_req_high = {32 + 4 + 1};
      bins tgt_out_rd_rsp_escape = {48 + 8 + 2};
      bins tgt_out_rd_rsp_adaptive = {48 + 8 + 3};
      bins tgt_out_wr_rsp_escape = {48 + 12 + 2};
      bins tgt_out_wr_rsp_adaptive = {48 + 12 + 3};
    }
    cp_flits: coverpoint flits {
      bins one = {1}; bins two_to_8 = {[2 : 8]}; bins nine_up = {[9 : $]};
    }
  endgroup

  // Exclusive outcomes per initiator-target pair: path = (ini * NUM_TGT + tgt) * 3 + outcome,
  // outcome 0 exclusive read EXOKAY, 1 exclusive write EXOKAY, 2 exclusive write OKAY (failed).
  covergroup cg_excl with function sample (int unsigned path);
    cp_path: coverpoint path {bins path[] = {[0 : NUM_INI * NUM_TGT * 3 - 1]};}
  endgroup

  // Atomics completed (B) at an initiator: AWATOP kind x outbound bytes, operation x
  // endianness of AtomicStore / AtomicLoad, kind x where it ran (target NI unit or subordinate),
  // kind x response.
  covergroup cg_amo with function sample (
      bit [1:0] kind, bit [2:0] op, bit big, int unsigned bytes, bit unit, bit [1:0] resp
  );
    cp_kind: coverpoint kind {bins store = {1}; bins load = {2}; bins swap_cmp = {3};}
    cp_op: coverpoint op {
      bins add = {0};
      bins clr = {1};
      bins eor = {2};
      bins set = {3};
      bins smax = {4};
      bins smin = {5};
      bins umax = {6};
      bins umin = {7};
    }
    cp_big: coverpoint big {bins little = {0}; bins big = {1};}
    cp_bytes: coverpoint bytes {
      bins b1 = {1}; bins b2 = {2}; bins b4 = {4}; bins b8 = {8}; bins b16 = {16}; bins b32 = {32};
    }
    cp_unit: coverpoint unit {bins subordinate = {0}; bins target_ni = {1};}
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    x_kind_bytes: cross cp_kind, cp_bytes;
    x_op_big: cross cp_op, cp_big;
    x_kind_unit: cross cp_kind, cp_unit;
    x_kind_resp: cross cp_kind, cp_resp;
  endgroup

  // AtomicSwap (0) and AtomicCompare (1) x outbound bytes.
  covergroup cg_amo_sc with function sample (bit cmp, int unsigned bytes);
    cp_cmp: coverpoint cmp {bins swap = {0}; bins compare = {1};}
    cp_bytes: coverpoint bytes {
      bins b1 = {1}; bins b2 = {2}; bins b4 = {4}; bins b8 = {8}; bins b16 = {16}; bins b32 = {32};
    }
    x_cmp_bytes: cross cp_cmp, cp_bytes;
  endgroup

  // AXI5 poison per granule: RPOISON at the initiator ports (every granule the model checks) and
  // WPOISON at the target ports, each granule poisoned and clean.
  covergroup cg_pois_r with function sample (int unsigned ini, int unsigned gran, bit poisoned);
    cp_ini: coverpoint ini {bins ini[] = {[0 : NUM_INI - 1]};}
    cp_gran: coverpoint gran {bins g0 = {0}; bins g1 = {1};}
    cp_pois: coverpoint poisoned {bins clean = {0}; bins poisoned = {1};}
    x_ini_pois: cross cp_ini, cp_pois;
    x_gran_pois: cross cp_gran, cp_pois;
  endgroup

  covergroup cg_pois_w with function sample (int unsigned tgt, int unsigned gran, bit poisoned);
    cp_tgt: coverpoint tgt {bins tgt[] = {[0 : NUM_TGT - 1]};}
    cp_gran: coverpoint gran {bins g0 = {0}; bins g1 = {1};}
    cp_pois: coverpoint poisoned {bins clean = {0}; bins poisoned = {1};}
    x_tgt_pois: cross cp_tgt, cp_pois;
    x_gran_pois: cross cp_gran, cp_pois;
  endgroup

  // Multicast replication at a router: its node, the number of branches of the packet, and
  // each port it left on (sampled once per port).
  covergroup cg_mcast_rtr with function sample (int unsigned node, int unsigned nbr);
    cp_node: coverpoint node {bins node[] = {[0 : NUM_NODES - 1]};}
    cp_nbr: coverpoint nbr {bins n[] = {[1 : MAX_BR]};}
  endgroup

  covergroup cg_mcast_port with function sample (int unsigned port);
    cp_port: coverpoint port {bins l = {0}; bins n = {1}; bins e = {2}; bins s = {3}; bins w = {4};}
  endgroup

  covergroup cg_mcast_copy with function sample (int unsigned inv, bit unicast);
    cp_inv: coverpoint inv {bins inv[] = {[0 : NUM_INV - 1]};}
    cp_kind: coverpoint unicast {bins mcast = {0}; bins unrolled = {1};}
    x_inv_kind: cross cp_inv, cp_kind;
  endgroup

  covergroup cg_mcast_set with function sample (int unsigned size, bit unrolled, bit [1:0] resp);
    cp_size: coverpoint size {bins size[] = {[1 : NUM_INV]};}
    cp_unrolled: coverpoint unrolled {bins tree = {0}; bins unrolled = {1};}
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2};}
  endgroup

  int unsigned flit_bytes;

  function new(int unsigned flit_bytes);
    this.flit_bytes = flit_bytes;
    cg_burst        = new();
    cg_order        = new();
    cg_route        = new();
    cg_pair         = new();
    cg_resp         = new();
    cg_stall        = new();
    cg_flit         = new();
    cg_excl         = new();
    cg_amo          = new();
    cg_amo_sc       = new();
    cg_pois_r       = new();
    cg_pois_w       = new();
    cg_mcast_rtr    = new();
    cg_mcast_port   = new();
    cg_mcast_copy   = new();
    cg_mcast_set    = new();
  endfunction

  virtual function void sample_mcast_branch(int unsigned node, logic [4:0] ports);
    cg_mcast_rtr.sample(node, $countones(ports));
    for (int unsigned p = 0; p < 5; p++) if (ports[p]) cg_mcast_port.sample(p);
  endfunction

  virtual function void sample_mcast_copy(int unsigned inv, bit unicast);
    cg_mcast_copy.sample(inv, unicast);
  endfunction

  virtual function void sample_mcast_set(int unsigned size, bit unrolled, bit [1:0] resp);
    cg_mcast_set.sample(size, unrolled, resp);
  endfunction

  virtual function void sample_poison(bit tgt_side, int unsigned port, int unsigned gran,
                                      bit poisoned);
    if (tgt_side) cg_pois_w.sample(port, gran, poisoned);
    else cg_pois_r.sample(port, gran, poisoned);
  endfunction

  virtual function void sample_issue(bsn_axi_txn t, int unsigned depth);
    bit unaligned = (t.addr & ((tb_addr_t'(1) << t.size) - 1)) != 0;
    bit split = (t.burst == BURST_INCR_C) && (t.len >= 16);
    cg_burst.sample(t.dir == AXI_WR, t.burst, t.size, int'(t.len) + 1, t.lock, unaligned, split);
    cg_order.sample(t.dir == AXI_WR, depth);
    cg_route.sample(t.ini, t.tgt, t.dir == AXI_WR);
    if (t.tgt >= 0)
      cg_pair.sample(t.ini * NUM_TGT + t.tgt, t.ini, t.dir == AXI_WR, t.burst, int'(t.len) + 1,
                     t.qos[3]);
  endfunction

  virtual function void sample_done(bsn_axi_txn t, bit [1:0] resp);
    cg_resp.sample(t.dir == AXI_WR, resp);
    if (t.dir == AXI_WR && t.atop[5:4] != 2'b00) begin
      int unsigned bytes = (int'(t.len) + 1) << t.size;
      cg_amo.sample(t.atop[5:4], t.atop[2:0], t.atop[3], bytes, t.amo_unit_tgt, resp);
      if (t.atop[5:4] == 2'b11) cg_amo_sc.sample(t.atop[0], bytes);
    end
    if (t.lock && t.tgt >= 0 && (resp == RESP_OKAY_C || resp == RESP_EXOKAY_C)) begin
      int unsigned k = (t.dir == AXI_RD) ? 0 : (resp == RESP_EXOKAY_C) ? 1 : 2;
      if (t.dir == AXI_WR || resp == RESP_EXOKAY_C)
        cg_excl.sample((t.ini * NUM_TGT + t.tgt) * 3 + k);
    end
  endfunction

  virtual function void sample_stall(bit tgt_side, int unsigned ch, int unsigned cycles);
    cg_stall.sample(tgt_side, ch, cycles);
  endfunction

  virtual function void sample_flit(bit is_tgt, bit is_out, int unsigned pkt_type, int unsigned vc,
                                    int unsigned flits);
    cg_flit.sample((int'(is_tgt) * 2 + int'(is_out)) * 16 + (pkt_type % 4) * 4 + vc, flits);
  endfunction
endclass
