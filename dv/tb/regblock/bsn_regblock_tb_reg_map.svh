// bsn_regblock_tb_reg_map: the register map, read at time zero from the register description
// (sw/bsn_regs.tsv: tab-separated "reg NAME OFFSET ACCESS DESCRIPTION" and
// "fld REG FIELD LSB WIDTH RESET DESCRIPTION [ACCESS]" and "arr PREFIX BASE STRIDE MAX
// DESCRIPTION" lines, '#' comments). The reg lines after an arr line are the registers of one
// block of that array (offsets within the block, names starting with PREFIX_), up to the next
// arr line; the map holds one copy per present block, named NAME[i] at BASE + STRIDE * i, for i
// below num_blocks in the regulator array (QOS) and below MAX in the others, and the words of
// the absent blocks stay unmapped. The typed part of the model is only the list of
// registers the tests name and, in bsn_regblock_tb_model, the behaviour the register
// specification gives them; a description without one of those registers fails.
class bsn_regblock_tb_reg_map;
  bsn_regblock_tb_reg regs[$];
  bsn_regblock_tb_reg by_name[string];
  bsn_regblock_tb_reg by_word[int unsigned];
  // register arrays: template registers, the array each belongs to, and placement
  bsn_regblock_tb_reg arr_regs[$];
  bsn_regblock_tb_reg arr_by_name[string];
  int unsigned arr_of[string];  // template register name -> index in the lists below
  string arr_prefixes[$];
  int unsigned arr_bases[$];
  int unsigned arr_strides[$];
  int unsigned arr_maxes[$];
  // placement of the regulator array (QOS)
  string arr_prefix;
  int unsigned arr_base;
  int unsigned arr_stride;
  int unsigned arr_max;
  int unsigned num_blocks;  // regulator blocks present (set before load)
  static string qos_prefix = "QOS";

  // Registers whose behaviour the model and the tests know from the register specification.
  static
  string
  required[] = '{
      "ID",
      "VERSION",
      "CFG0",
      "IRQ_STATUS",
      "IRQ_ENABLE",
      "ERR_STATUS",
      "ERR_ADDR_LO",
      "ERR_ADDR_HI",
      "ERR_ID",
      "TGT_LO_CAP",
      "CONG_BASE",
      "CONG_SEL",
      "CONG_VALUE"
  };
  // Registers of the regulator array that the tests name.
  static
  string
  required_arr[] = '{
      "QOS_CTRL",
      "QOS_RD_RATE",
      "QOS_RD_DEPTH",
      "QOS_WR_RATE",
      "QOS_WR_DEPTH",
      "QOS_OUTST",
      "QOS_URG",
      "QOS_COMMIT",
      "QOS_STATUS",
      "QOS_RD_BYTES",
      "QOS_WR_BYTES",
      "QOS_RD_STALL",
      "QOS_WR_STALL",
      "MCAST_GROUP"
  };

  // Name of register rname (an array register) in block i.
  static function string blk(string rname, int unsigned i);
    return $sformatf("%s[%0d]", rname, i);
  endfunction

  static function void split_tabs(string line, ref string cols[$]);
    int start;
    cols.delete();
    start = 0;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line.getc(i) == 8'h09) begin
        cols.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  static function string strip_eol(string s);
    int n;
    n = s.len();
    while (n > 0 && (s.getc(n - 1) == 8'h0a || s.getc(n - 1) == 8'h0d)) n--;
    if (n == 0) return "";
    return s.substr(0, n - 1);
  endfunction

  // "0x..." is hexadecimal, anything else decimal.
  static function bit parse_num(string s, output logic [31:0] v);
    v = '0;
    if (s.len() == 0) return 1'b0;
    if (s.len() > 2 && s.getc(0) == "0" && (s.getc(1) == "x" || s.getc(1) == "X")) begin
      v = s.substr(2, s.len() - 1).atohex();
      return 1'b1;
    end
    for (int i = 0; i < s.len(); i++) begin
      if (s.getc(i) < "0" || s.getc(i) > "9") return 1'b0;
    end
    v = s.atoi();
    return 1'b1;
  endfunction

  function bit load(string path);
    int                        fd;
    int                        lineno;
    string                     line;
    string                     cols   [$];
    logic               [31:0] offset;
    logic               [31:0] lsb;
    logic               [31:0] width;
    logic               [31:0] rst;
    access_e                   acc;
    bsn_regblock_tb_reg        r;
    bit                        in_arr;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open the register description %s", path));
      return 1'b0;
    end
    lineno = 0;
    in_arr = 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      lineno++;
      line = strip_eol(line);
      if (line.len() == 0 || line.getc(0) == "#") continue;
      split_tabs(line, cols);
      if (cols[0] == "arr" && cols.size() >= 5) begin
        logic [31:0] b;
        logic [31:0] st;
        logic [31:0] mx;
        bit          dup;
        dup = 1'b0;
        foreach (arr_prefixes[k]) if (arr_prefixes[k] == cols[1]) dup = 1'b1;
        if (dup || !parse_num(
                cols[2], b
            ) || !parse_num(
                cols[3], st
            ) || !parse_num(
                cols[4], mx
            ) || st == 0 || st[1:0] != 0 || b + st * mx > 4 * APB_WORDS) begin
          tb_error($sformatf("%s:%0d: bad or repeated register array line", path, lineno));
          continue;
        end
        in_arr = 1'b1;
        arr_prefixes.push_back(cols[1]);
        arr_bases.push_back(b);
        arr_strides.push_back(st);
        arr_maxes.push_back(mx);
        if (cols[1] == qos_prefix) begin
          arr_prefix = cols[1];
          arr_base   = b;
          arr_stride = st;
          arr_max    = mx;
        end
        continue;
      end
      if (cols[0] == "reg" && cols.size() >= 4 && in_arr) begin
        if (!parse_num(
                cols[2], offset
            ) || offset[1:0] != 0 || offset >= arr_strides[$] || cols[1].substr(
                0, arr_prefixes[$].len()
            ) != {arr_prefixes[$], "_"} || arr_by_name.exists(
                cols[1]
            ) || !(cols[3] == "RO" || cols[3] == "RW" || cols[3] == "W1C")) begin
          tb_error($sformatf("%s:%0d: bad register of the array", path, lineno));
          continue;
        end
        acc = (cols[3] == "RO") ? ACC_RO : (cols[3] == "RW") ? ACC_RW : ACC_W1C;
        r   = new(cols[1], offset, acc);
        arr_regs.push_back(r);
        arr_by_name[r.name] = r;
        arr_of[r.name]      = arr_prefixes.size() - 1;
        continue;
      end
      if (cols[0] == "fld" && cols.size() >= 6 && arr_by_name.exists(cols[1])) begin
        string facc;
        facc = (cols.size() >= 8) ? cols[7] : "";
        if (!parse_num(
                cols[3], lsb
            ) || !parse_num(
                cols[4], width
            ) || !parse_num(
                cols[5], rst
            ) || width == 0 || lsb + width > 32 ||
                !(facc == "" || facc == "RO" || facc == "WO")) begin
          tb_error($sformatf("%s:%0d: bad field line", path, lineno));
          continue;
        end
        arr_by_name[cols[1]].add_field(cols[2], lsb, width, rst, facc);
        continue;
      end
      if (cols[0] == "reg" && cols.size() >= 4) begin
        if (!parse_num(cols[2], offset)) begin
          tb_error($sformatf("%s:%0d: bad offset '%s'", path, lineno, cols[2]));
          continue;
        end
        case (cols[3])
          "RO":  acc = ACC_RO;
          "RW":  acc = ACC_RW;
          "W1C": acc = ACC_W1C;
          default: begin
            tb_error($sformatf("%s:%0d: unknown access '%s'", path, lineno, cols[3]));
            continue;
          end
        endcase
        if (offset[1:0] != 2'b00 || offset >= 4 * APB_WORDS) begin
          tb_error($sformatf("%s:%0d: offset %h not a word in the 4 KB window", path, lineno, offset
                   ));
          continue;
        end
        if (by_word.exists(offset >> 2) || by_name.exists(cols[1])) begin
          tb_error($sformatf("%s:%0d: register %s defined twice", path, lineno, cols[1]));
          continue;
        end
        r = new(cols[1], offset, acc);
        regs.push_back(r);
        by_name[r.name]    = r;
        by_word[offset>>2] = r;
      end else if (cols[0] == "fld" && cols.size() >= 6) begin
        if (!by_name.exists(cols[1])) begin
          tb_error($sformatf("%s:%0d: field of unknown register %s", path, lineno, cols[1]));
          continue;
        end
        if (!parse_num(
                cols[3], lsb
            ) || !parse_num(
                cols[4], width
            ) || !parse_num(
                cols[5], rst
            ) || width == 0 || lsb + width > 32) begin
          tb_error($sformatf("%s:%0d: bad field line", path, lineno));
          continue;
        end
        by_name[cols[1]].add_field(cols[2], lsb, width, rst, (cols.size() >= 8) ? cols[7] : "");
      end else begin
        tb_error($sformatf("%s:%0d: line not understood", path, lineno));
      end
    end
    $fclose(fd);
    // One copy of the array registers per present block.
    if (num_blocks > arr_max) begin
      tb_error($sformatf("%0d regulator blocks present, the array holds %0d", num_blocks, arr_max));
    end
    foreach (arr_prefixes[a]) begin
      int unsigned nb;
      nb = (arr_prefixes[a] == qos_prefix) ? num_blocks : arr_maxes[a];
      if (nb > arr_maxes[a]) nb = arr_maxes[a];
      for (int unsigned i = 0; i < nb; i++) begin
        foreach (arr_regs[k]) begin
          int unsigned o;
          if (arr_of[arr_regs[k].name] != a) continue;
          o = arr_bases[a] + arr_strides[a] * i + arr_regs[k].offset;
          if (by_word.exists(o >> 2)) begin
            tb_error($sformatf(
                     "array register %s overlaps %s", blk(arr_regs[k].name, i), by_word[o>>2].name
                     ));
            continue;
          end
          r = arr_regs[k].copy_as(blk(arr_regs[k].name, i), o);
          regs.push_back(r);
          by_name[r.name] = r;
          by_word[o>>2]   = r;
        end
      end
    end
    foreach (required_arr[i]) begin
      if (!arr_by_name.exists(required_arr[i])) begin
        tb_error($sformatf("array register %s missing from %s", required_arr[i], path));
      end
    end
    foreach (required[i]) begin
      if (!by_name.exists(required[i])) begin
        tb_error($sformatf("register %s missing from %s", required[i], path));
      end
    end
    tb_info($sformatf("register map: %0d registers read from %s", regs.size(), path));
    return regs.size() != 0;
  endfunction

  function bit is_mapped(logic [11:0] addr);
    return by_word.exists(int'(addr >> 2));
  endfunction

  function bsn_regblock_tb_reg get(string name);
    if (!by_name.exists(name)) begin
      tb_error($sformatf("register %s not in the map", name));
      return null;
    end
    return by_name[name];
  endfunction

  function bsn_regblock_tb_reg at(logic [11:0] addr);
    if (!is_mapped(addr)) return null;
    return by_word[int'(addr>>2)];
  endfunction

  function void print();
    foreach (regs[i]) begin
      $display("INFO  map %h %-12s %-3s mask %h reset %h", 12'(regs[i].offset), regs[i].name,
               regs[i].access_str(), regs[i].mask(), regs[i].reset_value());
    end
  endfunction
endclass
