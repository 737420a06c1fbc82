// bsn_rob_tb_part: one request packet of a transaction, i.e. one reorder-buffer slot: its
// allocation attributes, the response content that the network model chose for it, and the
// progress that the scoreboard observed (beats released, retirement).
class bsn_rob_tb_part;
  bsn_rob_tb_txn txn;
  int unsigned tnum;  // sequence number of the transaction
  int unsigned idx;  // part index within its transaction
  int unsigned ofs;  // index of the part's first beat within the transaction
  int unsigned len;  // beats - 1 (reads); the write data beats of the part (writes)
  bit write;
  bit last;  // alloc_last
  bit decerr;  // alloc_decerr
  int unsigned id;
  int unsigned stream;
  int slot = -1;
  bit [bsn_pkg::GEN_W-1:0] gen;  // generation the slot took (returned in txn.gen)
  longint alloc_cycle = -1;
  // Response content (reads: per beat; writes: the code of the response flit)
  data_t data[MAX_PKT_BEATS];
  bit [1:0] rresp[MAX_PKT_BEATS];
  longint beat_cycle[MAX_PKT_BEATS];  // cycle the beat was on net_in, -1 before
  longint r_cycle[MAX_PKT_BEATS];  // cycle of the beat's R handshake
  int unsigned cuts[$];  // reads: beats where a new response packet starts (empty: random)
  bit [1:0] wresp;  // writes: the code of the first response; with bcnt > 1 see wresps
  // Writes that gather several responses (a multicast write): bcnt responses of the one slot,
  // each with its own code; the slot completes with the last of them.
  int unsigned bcnt = 1;
  bit [1:0] wresps[$];
  int unsigned wresp_seen = 0;  // responses of the slot on the link so far
  bit [1:0] forced_wresps[$];  // codes chosen by a directed test (the rest random)
  longint done_cycle = -1;  // writes: response flit or lerr_valid cycle
  longint lerr_due = -1;  // local write DECERR: earliest lerr_valid cycle
  longint head0_cycle = -1;  // reads: head flit of the packet that carries beat 0
  // Scoreboard state
  int unsigned released = 0;  // R beats handed over
  longint last_hs_cycle = -1;  // R handshake of the last beat of the slot
  bit retired = 1'b0;
  longint retire_cycle = -1;
  longint reoffer_cycle = -1;  // first cycle at or after retirement that offers the slot

  function new(bsn_rob_tb_txn txn, int unsigned tnum, int unsigned idx, int unsigned ofs,
               int unsigned len, bit write, bit last, bit decerr);
    this.txn    = txn;
    this.tnum   = tnum;
    this.idx    = idx;
    this.ofs    = ofs;
    this.len    = len;
    this.write  = write;
    this.last   = last;
    this.decerr = decerr;
    foreach (beat_cycle[i]) beat_cycle[i] = -1;
    foreach (r_cycle[i]) r_cycle[i] = -1;
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  // Expected RDATA and RRESP of beat k of this slot.
  function data_t exp_data(int unsigned k);
    return decerr ? data_t'(0) : data[k];
  endfunction

  function bit [1:0] exp_rresp(int unsigned k);
    return decerr ? RESP_DECERR : rresp[k];
  endfunction

  // Cycle from which beat k is available to the unit (local DECERR: the allocation cycle).
  function longint avail_cycle(int unsigned k);
    return decerr ? alloc_cycle : beat_cycle[k];
  endfunction

  // Write part's response code as the unit must merge it: the merge of every gathered response
  // (DECERR over SLVERR over OKAY; EXOKAY only if all are EXOKAY).
  function bit [1:0] exp_wresp();
    bit [1:0] m;
    if (decerr) return RESP_DECERR;
    if (wresps.size() == 0) return wresp;
    m = RESP_EXOKAY;
    foreach (wresps[i]) m = resp_merge(axi_resp_e'(m), axi_resp_e'(wresps[i]));
    return m;
  endfunction

  function string name();
    return $sformatf(
        "%s txn %0d part %0d (slot %0d, ID %0d, stream %0d)",
        str_if(
            write, "write", "read"
        ),
        tnum,
        idx,
        slot,
        id,
        stream
    );
  endfunction
endclass
