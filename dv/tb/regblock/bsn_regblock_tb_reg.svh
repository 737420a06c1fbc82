// bsn_regblock_tb_reg: one register of the map as the register description gives it: name, byte
// offset, access type and its fields (name, lowest bit, width, reset value, and an access of
// the field's own: WO, a write action that reads zero, or RO, read state that writes leave
// alone). Bits outside every field are reserved and read as zero.
class bsn_regblock_tb_reg;
  string              name;
  int unsigned        offset;
  access_e            access;
  string              fld_name [$];
  int unsigned        fld_lsb  [$];
  int unsigned        fld_width[$];
  logic        [31:0] fld_reset[$];
  string              fld_acc  [$];  // "", "WO" or "RO"

  function new(string name, int unsigned offset, access_e access);
    this.name   = name;
    this.offset = offset;
    this.access = access;
  endfunction

  function void add_field(string fname, int unsigned lsb, int unsigned width, logic [31:0] rst,
                          string acc = "");
    fld_name.push_back(fname);
    fld_lsb.push_back(lsb);
    fld_width.push_back(width);
    fld_reset.push_back(rst);
    fld_acc.push_back(acc);
  endfunction

  // A copy under another name and offset (one block of a register array).
  function bsn_regblock_tb_reg copy_as(string cname, int unsigned coffset);
    bsn_regblock_tb_reg c;
    c = new(cname, coffset, access);
    foreach (fld_name[i])
    c.add_field(fld_name[i], fld_lsb[i], fld_width[i], fld_reset[i], fld_acc[i]);
    return c;
  endfunction

  // Bits of the fields with their own access acc ("WO" or "RO").
  function logic [31:0] acc_mask(string acc);
    logic [31:0] m;
    m = '0;
    foreach (fld_name[i]) if (fld_acc[i] == acc) m |= field_mask_at(i);
    return m;
  endfunction

  // Bits that a write stores and a read returns (of an RW register).
  function logic [31:0] rw_mask();
    return mask() & ~acc_mask("WO") & ~acc_mask("RO");
  endfunction

  function int find_field(string fname);
    foreach (fld_name[i]) if (fld_name[i] == fname) return i;
    return -1;
  endfunction

  function logic [31:0] field_mask_at(int i);
    logic [31:0] m;
    m = '0;
    for (int b = 0; b < 32; b++) begin
      if (b >= fld_lsb[i] && b < fld_lsb[i] + fld_width[i]) m[b] = 1'b1;
    end
    return m;
  endfunction

  // Mask of a named field; a missing field is an error of the testbench's map.
  function logic [31:0] field_mask(string fname);
    int i;
    i = find_field(fname);
    if (i < 0) begin
      tb_error($sformatf("register %s has no field %s in the description", name, fname));
      return '0;
    end
    return field_mask_at(i);
  endfunction

  // All bits that belong to a field.
  function logic [31:0] mask();
    logic [31:0] m;
    m = '0;
    foreach (fld_name[i]) m |= field_mask_at(i);
    return m;
  endfunction

  function logic [31:0] reset_value();
    logic [31:0] v;
    v = '0;
    foreach (fld_name[i]) begin
      if (fld_acc[i] != "WO") v |= (fld_reset[i] << fld_lsb[i]) & field_mask_at(i);
    end
    return v;
  endfunction

  // v with field fname set to x.
  function logic [31:0] put(logic [31:0] v, string fname, logic [31:0] x);
    int i;
    i = find_field(fname);
    if (i < 0) begin
      void'(field_mask(fname));
      return v;
    end
    return (v & ~field_mask_at(i)) | ((x << fld_lsb[i]) & field_mask_at(i));
  endfunction

  function logic [31:0] get(logic [31:0] v, string fname);
    int i;
    i = find_field(fname);
    if (i < 0) begin
      void'(field_mask(fname));
      return '0;
    end
    return (v & field_mask_at(i)) >> fld_lsb[i];
  endfunction

  function string access_str();
    case (access)
      ACC_RO:  return "RO";
      ACC_RW:  return "RW";
      default: return "W1C";
    endcase
  endfunction

  // "reads <got> (fields), expected <exp> (fields)", for messages.
  function string diff_str(logic [31:0] got, logic [31:0] exp, string what = "expected");
    string g;
    string e;
    g = fields_str(got);
    e = fields_str(exp);
    return $sformatf("%s reads %h (%s), %s %h (%s)", name, got, g, what, exp, e);
  endfunction

  // Field-by-field text of a value, for messages.
  function string fields_str(logic [31:0] v);
    string s;
    s = "";
    foreach (fld_name[i]) begin
      if (i != 0) s = {s, " "};
      s = {s, $sformatf("%s=%0h", fld_name[i], get(v, fld_name[i]))};
    end
    return s;
  endfunction
endclass
