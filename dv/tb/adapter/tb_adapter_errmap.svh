// Response map of the NI-side subordinate model, by address (1 MB regions, bits [23:20]):
// regions 0-7 answer OKAY (EXOKAY for exclusive accesses), 8 SLVERR, 9 DECERR, 10 DECERR on the
// low 2 KB of every 4 KB page and OKAY on the high half (so the two 256-beat parts of a split
// downsizer burst get different responses), 11 a per-8-byte hash of OKAY, SLVERR and DECERR.
// A write burst's response is that of its start address, a read beat's that of its address.
// The checkers apply the same map to the NI beats that the conversion model predicts.
class tb_adapter_errmap;
  localparam int unsigned RegionShift = 20;
  localparam int unsigned NumOkRegions = 8;
  localparam int unsigned RegionSlverr = 8;
  localparam int unsigned RegionDecerr = 9;
  localparam int unsigned RegionHalf = 10;
  localparam int unsigned RegionHash = 11;

  static function logic [1:0] resp_of(addr_t addr, logic lock);
    int unsigned     region;
    longint unsigned h;
    region = (addr >> RegionShift) & 4'hf;
    case (region)
      RegionSlverr: return RESP_SLVERR;
      RegionDecerr: return RESP_DECERR;
      RegionHalf: if (!addr[11]) return RESP_DECERR;
      RegionHash: begin
        h = ((addr >> 3) * 64'h9E37_79B9) >> 16;
        if (h % 4 == 2) return RESP_SLVERR;
        if (h % 4 == 3) return RESP_DECERR;
      end
      default: ;
    endcase
    return lock ? RESP_EXOKAY : RESP_OKAY;
  endfunction
endclass
