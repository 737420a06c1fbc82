// bsn_axi_sub_knobs: behaviour knobs of one AXI4 subordinate agent.
// Function: response latency range, response order across IDs (per ID the AXI order always
// holds), read-data interleaving, batching (hold responses until several are ready, to return
// them reversed), error pages (4 KB pages answered with SLVERR), outstanding limits and channel
// timing, slow pages whose reads answer after a set latency, and a hold of every READY for a
// set number of cycles (a test's stall window). Zero-wait: READY always high, first response
// beat in the cycle after the request.
class bsn_axi_sub_knobs;
  int unsigned lat_min = 0;  // cycles from request (AR, or last W beat) to response
  int unsigned lat_max = 20;
  sub_order_e order = SUB_ORDER_RANDOM;
  bit interleave_r = 1'b0;  // switch between read bursts of different IDs per beat
  int unsigned batch_n = 0;  // >0: hold responses until batch_n are ready (or batch_wait)
  int unsigned batch_wait = 2000;  // cycles
  int unsigned max_rd_out = 64;  // reads accepted and not yet answered
  int unsigned max_wr_out = 64;
  bit excl_en = 1'b1;  // exclusive access monitor
  bit w_before_aw = 1'b0;  // accept W beats before their AW
  bit err_page[bit [27:0]];  // address bits [39:12] of the SLVERR pages
  // Reads of these pages (address bits [39:12]) answer after the given latency in cycles
  // instead of a random one (a late response past the initiator NI's timeout).
  int unsigned slow_page[bit [27:0]];
  // While non-zero: ARREADY, AWREADY and WREADY are low; the driver counts it down by one per
  // cycle (a test sets it to stall the port for that many cycles).
  int unsigned ready_hold = 0;
  bsn_axi_timing tim;

  function new();
    tim = new();
  endfunction

  function void set_zero_wait();
    lat_min      = 0;
    lat_max      = 0;
    order        = SUB_ORDER_FIFO;
    interleave_r = 1'b0;
    batch_n      = 0;
    tim.set_zero_wait();
  endfunction

  function bit is_err(tb_addr_t a);
    return err_page.exists(a[39:12]);
  endfunction
endclass
