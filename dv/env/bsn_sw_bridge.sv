// bsn_sw_bridge: runs calls of the register driver (sw/bsn_driver.c) against the register block
// through the APB agent.
// Function: call() starts one driver call through DPI-C (dv/env/bsn_sw_dpi.c runs it on a thread
// of its own, in lock step with the simulation), runs every register access that the driver's
// read32/write32 hooks post as one APB transfer of the agent, and returns when the driver call
// has returned; its results are then in res[]. Every access is kept in acc (time of the completed
// transfer, direction, offset, data, PSLVERR). An access outside the 4 KB window or not word
// aligned, an access answered with PSLVERR and a call of more than max_accesses accesses are
// errors. Operation codes and argument slots: bsn_sw_dpi.c.

import "DPI-C" function int bsn_sw_call(int op);
import "DPI-C" function void bsn_sw_arg(
  int          idx,
  int unsigned value
);
import "DPI-C" function int unsigned bsn_sw_res(int idx);
import "DPI-C" function int bsn_sw_next(
  output int unsigned addr,
  output int unsigned wdata
);
import "DPI-C" function void bsn_sw_reply(int unsigned rdata);

class bsn_sw_bridge;
  // Operation codes and slot count of bsn_sw_dpi.c.
  localparam int OP_INIT = 0;
  localparam int OP_NUM_INI = 1;
  localparam int OP_QOS_PROGRAM = 2;
  localparam int OP_QOS_SHADOW_READ = 3;
  localparam int OP_QOS_COUNTERS_READ = 4;
  localparam int OP_QOS_COUNTERS_CLEAR = 5;
  localparam int OP_CONG_BASE_SET = 6;
  localparam int OP_CONG_READ = 7;
  localparam int OP_ERR_LOG_READ = 8;
  localparam int OP_ERR_LOG_CLEAR = 9;
  localparam int OP_IRQ_SERVICE = 10;
  localparam int OP_MCAST_SET_GROUP = 11;
  localparam int OP_MCAST_GET_GROUP = 12;
  localparam int SLOTS = 16;
  // Access kinds of bsn_sw_next.
  localparam int ACC_DONE = 0;
  localparam int ACC_READ = 1;
  localparam int ACC_WRITE = 2;
  // Driver return values (bsn_driver.h).
  localparam int BSN_OK = 0;
  localparam int BSN_ERR_ARG = -1;
  localparam int BSN_ERR_TIMEOUT = -2;

  typedef struct {
    longint    t;
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit        slverr;
  } acc_t;

  string        name                 = "sw_bridge";
  bsn_apb_agent apb;
  int unsigned  max_accesses         = 5000;
  int unsigned  res         [SLOTS];
  acc_t         acc         [    $];
  // Accesses of the last call: acc[call_first .. acc.size()-1].
  int unsigned  call_first;

  function new(bsn_apb_agent apb);
    this.apb = apb;
  endfunction

  // One driver call with the given arguments (slot order of bsn_sw_dpi.c).
  task call(int op, int unsigned args[$] = {});
    int unsigned n = 0;
    call_first = acc.size();
    foreach (args[k]) bsn_sw_arg(k, args[k]);
    if (bsn_sw_call(op) != 0) begin
      bsn_tb_log::error(name, $sformatf("driver call %0d could not start", op));
      return;
    end
    forever begin
      int unsigned addr;
      int unsigned wdata;
      int          kind = bsn_sw_next(addr, wdata);
      acc_t        a;
      if (kind == ACC_DONE) break;
      n++;
      a.write = (kind == ACC_WRITE);
      a.addr  = addr[11:0];
      a.data  = wdata;
      if (addr >= 32'h1000 || addr[1:0] != 2'b00 || n > max_accesses) begin
        bsn_tb_log::error(
            name, $sformatf(
            "driver call %0d: access %0d to 0x%08h outside the register window", op, n, addr));
        // Let the driver run on with a zero read; it ends within its poll budgets.
        bsn_sw_reply(0);
        continue;
      end
      if (a.write) apb.write(a.addr, a.data, a.slverr);
      else apb.read(a.addr, a.data, a.slverr);
      a.t = $time;
      if (a.slverr)
        bsn_tb_log::error(
            name, $sformatf(
            "driver call %0d: PSLVERR on the %s of 0x%03h", op, a.write ? "write" : "read", a.addr
            ));
      acc.push_back(a);
      bsn_sw_reply(a.write ? 0 : a.data);
    end
    foreach (res[k]) res[k] = bsn_sw_res(k);
  endtask

  // Return value of the last call (result 0), as the driver's signed int.
  function int ret();
    return int'(res[0]);
  endfunction

  // Writes of the last call, in order.
  function void writes(output acc_t w[$]);
    w.delete();
    for (int unsigned k = call_first; k < acc.size(); k++) if (acc[k].write) w.push_back(acc[k]);
  endfunction

  function int unsigned n_call_accesses();
    return acc.size() - call_first;
  endfunction
endclass
