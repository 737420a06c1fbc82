// bsn_axi_timing: VALID and READY timing knobs of one agent, and the random draws from them.
// Function: idle cycles before a VALID (short gaps, and rare long stalls), and the READY level of
// each cycle (random low cycles, and rare long low stretches). Zero-wait timing: VALID without
// gaps and READY always high.
class bsn_axi_timing;
  int unsigned valid_gap_pct = 20;  // percent of transfers preceded by a short gap
  int unsigned valid_gap_max = 4;  // cycles
  int unsigned valid_stall_pml = 3;  // per mille of transfers preceded by a long stall
  int unsigned ready_pct = 80;  // percent of cycles with READY high
  int unsigned ready_stall_pml = 2;  // per mille of cycles starting a long READY stall
  int unsigned stall_min = 40;  // long stall length, cycles
  int unsigned stall_max = 250;

  function void set_zero_wait();
    valid_gap_pct   = 0;
    valid_stall_pml = 0;
    ready_pct       = 100;
    ready_stall_pml = 0;
  endfunction

  function void set_heavy_backpressure();
    valid_gap_pct   = 40;
    valid_gap_max   = 8;
    valid_stall_pml = 10;
    ready_pct       = 45;
    ready_stall_pml = 4;
  endfunction

  // Idle cycles to insert before the next VALID.
  function int unsigned gap();
    if (valid_stall_pml != 0 && $urandom_range(999) < valid_stall_pml)
      return $urandom_range(stall_max, stall_min);
    if (valid_gap_pct != 0 && $urandom_range(99) < valid_gap_pct)
      return $urandom_range(valid_gap_max, 1);
    return 0;
  endfunction

  // READY for the next cycle; stall counts the remaining cycles of a long stall.
  function bit ready(ref int unsigned stall);
    if (stall != 0) begin
      stall--;
      return 1'b0;
    end
    if (ready_stall_pml != 0 && $urandom_range(999) < ready_stall_pml) begin
      stall = $urandom_range(stall_max, stall_min);
      return 1'b0;
    end
    return ($urandom_range(99) < ready_pct);
  endfunction
endclass
