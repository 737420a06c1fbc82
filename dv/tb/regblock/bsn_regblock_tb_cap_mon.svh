// bsn_regblock_tb_cap_mon: monitor of tgt_lo_cap on noc_clk, on in every test. From the bound
// after reset on, every sample must be known and equal to a TGT_LO_CAP value written since
// reset (the reset value first), never one older than a value already shown: the output may
// skip values of back-to-back writes (the latest written value wins) but not go back or show a
// value never written. Before the bound the output is not checked.
class bsn_regblock_tb_cap_mon;
  virtual bsn_regblock_tb_if       vif;
  bsn_regblock_tb_model            model;
  logic                      [7:0] last;
  longint                          last_change_time = 0;
  int unsigned                     n_changes        = 0;

  function new(virtual bsn_regblock_tb_if vif, bsn_regblock_tb_model model);
    this.vif   = vif;
    this.model = model;
  endfunction

  task run();
    forever begin
      @(posedge vif.noc_clk);
      observe();
    end
  endtask

  function void observe();
    logic [7:0] v;
    int         j;
    v = vif.tgt_lo_cap;
    if (v !== last) begin
      last_change_time = $time;
      n_changes++;
    end
    last = v;
    if (vif.noc_rst !== 1'b0 || model.in_reset || $time < model.cap_valid_from) return;
    if ($isunknown(v)) begin
      tb_error("tgt_lo_cap unknown", "cap_x");
      return;
    end
    j = -1;
    for (int i = model.cap_idx; i < model.cap_hist.size(); i++) begin
      if (model.cap_hist[i] == v) begin
        j = i;
        break;
      end
    end
    if (j < 0) begin
      tb_error($sformatf(
               "tgt_lo_cap %h: not TGT_LO_CAP %h or a value written after it",
               v,
               model.cap_hist[model.cap_idx]
               ), "cap_value");
      return;
    end
    model.cap_idx = j;
  endfunction
endclass
