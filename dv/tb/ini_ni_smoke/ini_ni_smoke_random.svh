// Test "random" of ini_ni_smoke, included in ini_ni_smoke_harness: rounds of random writes (one
// 4 KB page each, some unmapped) with concurrent random reads of a read-only area, then a full
// read-back of every written page; random burst types, sizes, lengths, IDs, QoS, gaps, ready,
// credit and response delays, responses in random order.

// One random transaction in the write area (one 4 KB page per write, page index pg) or
// in the read-only area.
task automatic rand_txn(bit is_write, int unsigned pg, int r);
  int unsigned     size;
  int unsigned     len;
  int unsigned     max_beats;
  axi_burst_e      burst;
  longint unsigned ofs;
  int unsigned     id;
  int unsigned     qos;
  bit              lock;
  size = $urandom_range(MaxSize, 0);
  qos  = $urandom_range(15, 0);
  id   = $urandom_range((NumIds > ID_TRK_ENTRIES + 4) ? ID_TRK_ENTRIES + 4 : NumIds - 1, 0);
  lock = 0;
  case ($urandom_range(
      9, 0
  ))
    0: begin
      burst = BURST_WRAP;
      len   = (2 << $urandom_range(3, 0)) - 1;
    end
    1: begin
      burst = BURST_FIXED;
      len   = $urandom_range(15, 0);
    end
    default: begin
      burst     = BURST_INCR;
      max_beats = 4096 >> size;
      if (max_beats > 256) max_beats = 256;
      len = ($urandom_range(3, 0) == 0) ? $urandom_range(max_beats - 1, 0) : $urandom_range(20, 0);
      if ($urandom_range(9, 0) == 0 && len < 16) lock = 1;
    end
  endcase
  // start offset inside the page so that the burst does not cross it
  if (burst == BURST_INCR) begin
    longint unsigned span;
    span = longint'(len + 1) << size;
    ofs  = $urandom_range(4096 - int'(span), 0);
    if ($urandom_range(1, 0) == 1) ofs = (ofs >> size) << size;
  end else begin
    longint unsigned span;
    span = longint'(len + 1) << size;
    ofs  = ($urandom_range(4095, 0) >> size) << size;
    if (burst == BURST_WRAP) begin
      if (ofs + span > 4096) ofs = 0;
    end
  end
  if (r < 0) begin
    if (is_write) u_mgr.write(id, unmapped_addr(64'h1000 * pg + ofs), len, size, burst, qos);
    else u_mgr.read(id, unmapped_addr(64'h1000 * pg + ofs), len, size, burst, qos);
  end else if (is_write) begin
    u_mgr.write(id, reg_addr(r, 64'h1000 * pg + ofs), len, size, burst, qos, lock);
  end else begin
    u_mgr.read(id, reg_addr(r, 64'h10_0000 + 64'h1000 * pg + ofs), len, size, burst, qos, lock);
  end
endtask

task automatic run_random();
  crd_delay_max = 3;
  rsp_delay_max = 30;
  rsp_shuffle   = 1;
  rsp_hold      = 0;
  for (int round = 0; round < 6; round++) begin
    int unsigned pages  [$];
    int          regions[$];
    gap_max   = (round % 3 == 0) ? 0 : 4;
    ready_pct = (round % 2 == 0) ? 100 : 60;
    // writes (one page each) with concurrent reads of the read-only area
    for (int i = 0; i < 40; i++) begin
      int r;
      r = (NUM_REGIONS > 1 && $urandom_range(3, 0) == 0) ? 1 : 0;
      if ($urandom_range(15, 0) == 0) r = -1;
      pages.push_back(round * 40 + i);
      regions.push_back(r);
      rand_txn(1, round * 40 + i, r);
      rand_txn(0, $urandom_range(255, 0), (NUM_REGIONS > 1 && $urandom_range(1, 0)) ? 1 : 0);
    end
    settle();
    // read back every written page in full
    for (int i = 0; i < pages.size(); i++) begin
      if (regions[i] >= 0) begin
        u_mgr.read($urandom_range(NumIds - 1, 0), reg_addr(regions[i], 64'h1000 * pages[i]),
                   (4096 >> MaxSize) > 256 ? 255 : (4096 >> MaxSize) - 1, MaxSize);
      end
    end
    settle();
    $display("%s random round %0d done at cycle %0d, %0d errors", NAME, round, cycle, errors);
  end
endtask
