// bsn_rob_tb_txn: one AXI transaction (one R burst or one write with its B) as the initiator NI
// receives it, with its split into parts of at most MAX_PKT_BEATS beats (one slot each).
// randomize() draws the whole transaction at once from unconstrained fields (the constraint
// solver is too slow for long runs); post_randomize() shapes them by the knobs of the
// configuration and sizes the parts. Directed tests set the shape and call make_parts().
class bsn_rob_tb_txn;
  rand bit [31:0] r_dir;
  rand bit [31:0] r_id;
  rand bit [31:0] r_beats;
  rand bit [31:0] r_long;
  rand bit [31:0] r_decerr;
  rand bit [31:0] r_split;

  bsn_rob_tb_cfg cfg;
  int unsigned num;  // sequence number, for messages
  bit write;
  int unsigned id;
  int unsigned nbeats;  // beats of the burst (reads) or W beats (writes)
  bit decerr;  // whole transaction answered locally with DECERR
  bit hold = 1'b0;  // network holds the responses until release_txn()
  bsn_rob_tb_part parts[$];

  // Progress
  int stream = -1;  // ID-tracker slot, bound at admission
  int unsigned next_part = 0;  // next part to allocate
  int unsigned rel_beats = 0;  // R beats handed over
  longint first_rvalid_cycle = -1;
  longint first_bvalid_cycle = -1;
  longint b_cycle = -1;  // B handshake
  bit done = 1'b0;  // R burst or B complete

  function new(bsn_rob_tb_cfg cfg, int unsigned num);
    this.cfg = cfg;
    this.num = num;
  endfunction

  function void post_randomize();
    int unsigned nid;
    nid = (cfg.num_ids == 0) ? 1 : cfg.num_ids;
    if (nid > cfg.id_space()) nid = cfg.id_space();
    write  = (r_dir % 100) < cfg.write_pct;
    id     = r_id % nid;
    decerr = (r_decerr % 100) < cfg.decerr_pct;
    if ((r_long % 100) < cfg.long_pct) nbeats = 1 + (r_beats % 256);
    else nbeats = 1 + (r_beats % cfg.max_beats);
    make_parts((r_split % 100) < cfg.limit_split_pct);
    if (write && parts.size() == 1 && !parts[0].decerr && chance(cfg.gather_pct)) begin
      parts[0].bcnt = $urandom_range(cfg.bcnt_max, 2);
    end
  endfunction

  // Split nbeats into parts: at the packet limit (16, 16, ..., rest) or in random sizes of at
  // most MAX_PKT_BEATS. A part of a transaction that is not DECERR as a whole is DECERR on its
  // own with probability part_decerr_pct.
  function void make_parts(bit at_limit);
    int unsigned left;
    int unsigned ofs;
    int unsigned n;
    int unsigned idx;
    parts.delete();
    left = nbeats;
    ofs  = 0;
    idx  = 0;
    while (left > 0) begin
      n = at_limit ? MAX_PKT_BEATS : $urandom_range(MAX_PKT_BEATS, 1);
      if (n > left) n = left;
      left -= n;
      add_part(ofs, n, decerr || chance(cfg.part_decerr_pct), left == 0);
      ofs += n;
      idx++;
    end
  endfunction

  // Explicit part sizes (beats of each part), for directed tests.
  function void set_parts(int unsigned sizes[$]);
    int unsigned ofs;
    parts.delete();
    ofs = 0;
    foreach (sizes[i]) begin
      add_part(ofs, sizes[i], decerr, i == sizes.size() - 1);
      ofs += sizes[i];
    end
    nbeats = ofs;
  endfunction

  function void add_part(int unsigned ofs, int unsigned n, bit part_decerr, bit is_last);
    bsn_rob_tb_part p;
    p    = new(this, num, parts.size(), ofs, n - 1, write, is_last, part_decerr);
    p.id = id;
    parts.push_back(p);
  endfunction

  // Part that holds beat b of the burst.
  function bsn_rob_tb_part part_of_beat(int unsigned b);
    foreach (parts[i]) if (b >= parts[i].ofs && b <= parts[i].ofs + parts[i].len) return parts[i];
    return null;
  endfunction

  function bit all_allocated();
    return next_part == parts.size();
  endfunction

  function string name();
    return $sformatf(
        "%s txn %0d (ID %0d, %0d beats, %0d parts%s)",
        str_if(
            write, "write", "read"
        ),
        num,
        id,
        nbeats,
        parts.size(),
        str_if(
            decerr, ", DECERR", ""
        )
    );
  endfunction
endclass
