// bsn_par_check: data parity check of one beat where data leaves the fabric at a W output (target
// NI, invalidation NI); the reorder buffer checks its R beats before its R output queue.
// Function: recomputes the even parity of every 64-bit granule of the beat and compares it with
// the parity carried with the beat. The poison toward AXI is the carried poison, OR'd with the
// mismatch of each granule while the check is enabled. err is one registered pulse per
// transferred beat (beat_fire) with at least one mismatching granule.
// Latency: poison_out is combinational from the beat (a 6-level XOR tree, a compare and an OR
// after the output register or FIFO that drives the beat); err one cycle after the transfer.
// Handshakes: none; beat_fire is the AXI handshake of the beat.
module bsn_par_check #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned PAR_N  = bsn_ras_pkg::grans(DATA_W)
) (
    // Clock and synchronous reset (for the error pulse)
    input  logic              clk,
    input  logic              rst,
    // Check enable (RAS_CTRL.DPAR_EN, in this clock domain)
    input  logic              en,
    // The beat, its carried parity and poison, and its transfer
    input  logic [DATA_W-1:0] data,
    input  logic [ PAR_N-1:0] dpar,
    input  logic [ PAR_N-1:0] poison_in,
    input  logic              beat_fire,
    // Poison toward AXI and the error pulse toward the error log
    output logic [ PAR_N-1:0] poison_out,
    output logic              err
);

  if (PAR_N != bsn_ras_pkg::grans(DATA_W) || DATA_W > bsn_ras_pkg::MAX_DATA_W) begin : g_bad_w
    $error("bsn_par_check: PAR_N must be the granule count of DATA_W (at most 128 bits)");
  end

  logic [bsn_ras_pkg::MAX_GRANS-1:0] par_all;
  logic [                 PAR_N-1:0] mismatch;
  logic                              err_q;

  assign par_all    = bsn_ras_pkg::gran_parity(bsn_ras_pkg::MAX_DATA_W'(data));
  assign mismatch   = (par_all[PAR_N-1:0] ^ dpar) & {PAR_N{en}};
  assign poison_out = poison_in | mismatch;

  always_ff @(posedge clk) begin
    if (rst) begin
      err_q <= 1'b0;
    end else begin
      err_q <= beat_fire && (mismatch != '0);
    end
  end

  assign err = err_q;

  // Granules above DATA_W do not exist.
  logic unused_par;
  assign unused_par = ^par_all;

endmodule
