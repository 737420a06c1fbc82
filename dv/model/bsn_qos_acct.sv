// bsn_qos_acct: regulated-bandwidth accounting of the reference model.
// Function: counts, per initiator and direction, the bytes and transactions accepted at the
// initiator port, and the bytes inside a measurement window that a test opens and closes. A QoS
// test compares each regulated initiator's share of a target port with its programmed rate;
// set_rate() records the programmed token-bucket rate (bytes per agent_clk cycle) and depth so
// the check sits next to the counts. The regulators' register programming is not modelled here.
class bsn_qos_acct;
  int unsigned num_ini;
  longint      bytes     [][2];  // [initiator][direction: 0 read, 1 write], whole test
  longint      txns      [][2];
  longint      win_bytes [][2];  // inside the open window
  real         rate      [][2];  // programmed rate, bytes per cycle; 0: not regulated
  longint      depth     [][2];
  bit          win_open;
  longint      win_start;
  longint      win_end;

  function new(int unsigned num_ini);
    this.num_ini = num_ini;
    bytes        = new[num_ini];
    txns         = new[num_ini];
    win_bytes    = new[num_ini];
    rate         = new[num_ini];
    depth        = new[num_ini];
    foreach (bytes[i]) begin
      bytes[i]     = '{0, 0};
      txns[i]      = '{0, 0};
      win_bytes[i] = '{0, 0};
      rate[i]      = '{0.0, 0.0};
      depth[i]     = '{0, 0};
    end
  endfunction

  function void set_rate(int unsigned ini, bit is_write, real bytes_per_cycle, longint bucket);
    rate[ini][is_write]  = bytes_per_cycle;
    depth[ini][is_write] = bucket;
  endfunction

  // One request accepted at the initiator port.
  function void account(int unsigned ini, bit is_write, int unsigned nbytes);
    bytes[ini][is_write] += nbytes;
    txns[ini][is_write]++;
    if (win_open) win_bytes[ini][is_write] += nbytes;
  endfunction

  function void open_window();
    foreach (win_bytes[i]) win_bytes[i] = '{0, 0};
    win_open  = 1'b1;
    win_start = $time;
  endfunction

  function void close_window();
    win_open = 1'b0;
    win_end  = $time;
  endfunction

  // Share of initiator ini among all bytes of the window in one direction.
  function real share(int unsigned ini, bit is_write);
    longint total = 0;
    foreach (win_bytes[i]) total += win_bytes[i][is_write];
    return (total == 0) ? 0.0 : real'(win_bytes[ini][is_write]) / real'(total);
  endfunction
endclass
