// bsn_apb_txn: one APB4 transfer: address, direction, write data and strobes, protection, and the
// observed read data and PSLVERR.
class bsn_apb_txn;
  rand bit     [11:0] addr;
  rand bit            write;
  rand bit     [31:0] wdata;
  rand bit     [ 3:0] strb;
  rand bit     [ 2:0] prot;
  bit          [31:0] rdata;
  bit                 slverr;
  int unsigned        wait_states;  // cycles with PENABLE high and PREADY low

  constraint c_align {addr[1:0] == 2'b00;}
  constraint c_strb {!write -> strb == 4'b0000;}

  function string sprint();
    return $sformatf(
        "%s addr=%03h wdata=%08h strb=%b rdata=%08h slverr=%0d",
        write ? "WR" : "RD",
        addr,
        wdata,
        strb,
        rdata,
        slverr
    );
  endfunction
endclass
