// bsn_rob_tb_cfg: unit parameters of the build and the traffic knobs of one test. The tests set
// the knobs before traffic starts; some may be changed between phases of a test.
class bsn_rob_tb_cfg;
  // Unit parameters (from the top-level parameters of the build)
  int unsigned entries;
  int unsigned flit_w;
  int unsigned id_w;
  int unsigned streams;

  // Transactions
  int unsigned num_txns = 200;  // transactions of the main random phase
  int unsigned num_ids = 8;  // distinct AXI IDs in use (may exceed streams)
  int unsigned write_pct = 40;  // share of write transactions
  int unsigned max_beats = 48;  // beats of a transaction: 1..max_beats (up to 256)
  int unsigned long_pct = 5;  // share of transactions of up to 256 beats
  int unsigned limit_split_pct = 50;  // share split at the packet limit (else random part sizes)
  int unsigned decerr_pct = 5;  // share of locally answered (DECERR) transactions
  int unsigned part_decerr_pct = 0;  // share of single DECERR parts in other transactions
  int unsigned max_active = 2;  // transactions per direction allocating at the same time
  int unsigned alloc_gap_pct = 10;  // cycles in which the driver does not allocate
  int unsigned lerr_delay_max = 40;  // cycles from allocation to lerr_valid (at least 1)
  // Gathered writes (multicast): share of single-part network writes that gather 2..bcnt_max
  // responses in their slot
  int unsigned gather_pct = 0;
  int unsigned bcnt_max = 16;

  // Network model
  int unsigned rsp_delay_min = 2;  // cycles from allocation to the first possible response flit
  int unsigned rsp_delay_max = 120;
  int unsigned max_pkts = 4;  // response packets per read slot (1..16)
  int unsigned net_gap_pct = 15;  // idle cycles on the response link
  int unsigned vc_switch_pct = 50;  // chance to send on the other VC when both have a packet
  bit net_fifo = 1'b0;  // 1: packets in release order, else random order
  int unsigned rresp_w[4] = '{80, 5, 10, 5};  // R beat codes OKAY, EXOKAY, SLVERR, DECERR
  int unsigned wresp_w[4] = '{60, 20, 15, 5};  // B codes of the write responses

  // AXI sink
  int unsigned rready_pct = 80;
  int unsigned bready_pct = 80;
  int unsigned stall_pct = 0;  // chance per cycle to start a long stall
  int unsigned stall_max = 0;  // longest stall in cycles

  // Checks and limits
  bit check_interleave = 1'b1;  // R interleave rule of the specification
  longint max_cycles = 400000;  // watchdog: test fails beyond this cycle
  longint hang_cycles = 20000;  // watchdog: no progress with work outstanding

  function new(int unsigned entries, int unsigned flit_w, int unsigned id_w, int unsigned streams);
    this.entries = entries;
    this.flit_w  = flit_w;
    this.id_w    = id_w;
    this.streams = streams;
  endfunction

  // Number of distinct IDs that fit the ID width.
  function int unsigned id_space();
    return (id_w >= 8) ? 256 : (1 << id_w);
  endfunction

  // Optional overrides of the main knobs from the command line.
  function void apply_plusargs();
    int unsigned v;
    if ($value$plusargs("txns=%d", v)) num_txns = v;
    if ($value$plusargs("ids=%d", v)) num_ids = v;
    if ($value$plusargs("max_cycles=%d", v)) max_cycles = v;
  endfunction
endclass
