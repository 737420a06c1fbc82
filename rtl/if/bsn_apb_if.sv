// bsn_apb_if: one APB4 port (AMBA APB protocol, version 2.0 signals PREADY, PSLVERR, PSTRB,
// PPROT).
// Function: the register block's configuration port on apb_clk.
// Handshakes: setup phase (PSEL high, PENABLE low) then access phase (PENABLE high) until PREADY;
// PSLVERR is valid in the last cycle of the access phase.
// Latency: none (interface only).
interface bsn_apb_if #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
);
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [  ADDR_W-1:0] paddr;
  logic [  DATA_W-1:0] pwdata;
  logic [DATA_W/8-1:0] pstrb;
  logic [         2:0] pprot;
  logic [  DATA_W-1:0] prdata;
  logic                pready;
  logic                pslverr;

  modport mgr(
      output psel,
      output penable,
      output pwrite,
      output paddr,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );

  modport sub(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );

  modport mon(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      input prdata,
      input pready,
      input pslverr
  );

endinterface
