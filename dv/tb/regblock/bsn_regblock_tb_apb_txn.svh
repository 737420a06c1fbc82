// bsn_regblock_tb_apb_txn: one APB4 transfer: direction, address, write data, PSTRB, PPROT and
// the idle cycles before its setup phase; after the transfer, the read data, PSLVERR, the wait
// states seen and the time of the completing edge. The whole transfer is randomized in one call
// with $urandom (no constraint solver).
class bsn_regblock_tb_apb_txn;
  bit                 write;
  logic        [11:0] addr;
  logic        [31:0] wdata;
  logic        [ 3:0] strb;
  logic        [ 2:0] prot;
  int unsigned        idle;
  // results
  logic        [31:0] rdata;
  logic               slverr;
  int unsigned        wait_states;
  longint             done_time;
  bit                 aborted;  // reset seen before the transfer completed

  function new(bit write = 1'b0, logic [11:0] addr = '0, logic [31:0] wdata = '0,
               logic [3:0] strb = 4'hf);
    this.write       = write;
    this.addr        = addr;
    this.wdata       = wdata;
    this.strb        = write ? strb : 4'h0;
    this.prot        = '0;
    this.idle        = 0;
    this.rdata       = '0;
    this.slverr      = 1'b0;
    this.wait_states = 0;
    this.done_time   = 0;
    this.aborted     = 1'b0;
  endfunction

  // Random PPROT and idle gap: no idle cycle with zero_pct percent, else 1..max_idle.
  function void rand_timing(int unsigned max_idle, int unsigned zero_pct);
    prot = 3'($urandom);
    if (max_idle == 0 || chance(zero_pct)) idle = 0;
    else idle = $urandom_range(max_idle, 1);
  endfunction

  // A whole random transfer to a word of the window.
  function void rand_all(int unsigned max_idle, int unsigned zero_pct);
    write = 1'($urandom);
    addr  = {10'($urandom), 2'b00};
    wdata = $urandom;
    strb  = write ? 4'($urandom) : 4'h0;
    rand_timing(max_idle, zero_pct);
  endfunction

  function string sprint();
    if (write) return $sformatf("write %h data %h strb %b prot %b", addr, wdata, strb, prot);
    return $sformatf("read %h prot %b -> %h%s", addr, prot, rdata, pick(slverr, " PSLVERR", ""));
  endfunction
endclass
