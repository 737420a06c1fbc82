// Sparse byte-addressed memory. Bytes never written read as a fixed function of their address,
// so that the reference memory and the subordinate memory agree before any write. Bytes whose
// content the reference cannot know (written by a burst that ended in an error or was cut by a
// reset) are marked unknown and not checked.
class tb_adapter_mem;
  local byte unsigned bytes[longint unsigned];
  local bit           unknown[longint unsigned];

  static function byte unsigned initial_byte(longint unsigned a);
    return byte'((a * 131) ^ (a >> 8) ^ 8'h5a);
  endfunction

  function byte unsigned read(longint unsigned a);
    if (bytes.exists(a)) return bytes[a];
    return initial_byte(a);
  endfunction

  function void write(longint unsigned a, byte unsigned v);
    bytes[a] = v;
    if (unknown.exists(a)) unknown.delete(a);
  endfunction

  function void mark_unknown(longint unsigned a);
    unknown[a] = 1'b1;
  endfunction

  function bit is_unknown(longint unsigned a);
    return unknown.exists(a);
  endfunction
endclass
