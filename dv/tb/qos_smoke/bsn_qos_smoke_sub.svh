// qos_smoke_sub: AXI4 subordinate on the regulator's dn port (in place of the width and clock
// adapter). AxREADY and WREADY toggle with their probabilities; reads return len + 1 R beats in
// order, writes one B after their last W beat, each at least latency cycles (a random number
// from latency to latency_max) after the address.
class qos_smoke_sub;
  axi_vif_t    vif;
  clk_vif_t    ck;
  int unsigned p_arready = 100;
  int unsigned p_awready = 100;
  int unsigned p_wready  = 100;
  int unsigned latency   = 4;
  int unsigned latency_max = 0;  // below latency: fixed latency
  longint unsigned cycle = 0;
  // Accepted reads: id, len, cycle due; writes: id, cycle due; W bursts completed
  int unsigned rd_id [$];
  int unsigned rd_len[$];
  longint unsigned rd_due[$];
  int unsigned wr_id [$];
  longint unsigned wr_due[$];
  int unsigned wlast_seen = 0;

  function new(axi_vif_t vif, clk_vif_t ck);
    this.vif = vif;
    this.ck  = ck;
  endfunction

  function int unsigned delay();
    return (latency_max > latency) ? $urandom_range(latency_max, latency) : latency;
  endfunction

  task automatic run();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
    fork
      addr_loop();
      r_loop();
      b_loop();
    join_none
  endtask

  task automatic addr_loop();
    forever begin
      @(posedge ck.agent_clk);
      cycle++;
      if (vif.arvalid && vif.arready) begin
        rd_id.push_back(int'(vif.arid));
        rd_len.push_back(int'(vif.arlen));
        rd_due.push_back(cycle + delay());
      end
      if (vif.awvalid && vif.awready) begin
        wr_id.push_back(int'(vif.awid));
        wr_due.push_back(cycle + delay());
      end
      if (vif.wvalid && vif.wready && vif.wlast) wlast_seen++;
      vif.arready <= !ck.agent_rst && ($urandom_range(99) < p_arready);
      vif.awready <= !ck.agent_rst && ($urandom_range(99) < p_awready);
      vif.wready  <= !ck.agent_rst && ($urandom_range(99) < p_wready);
    end
  endtask

  task automatic r_loop();
    int unsigned beat = 0;
    forever begin
      @(posedge ck.agent_clk);
      if (vif.rvalid && vif.rready) begin
        if (vif.rlast) begin
          void'(rd_id.pop_front());
          void'(rd_len.pop_front());
          void'(rd_due.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (!vif.rvalid || vif.rready) begin
        if ((rd_id.size() > 0) && (rd_due[0] <= cycle)) begin
          vif.rvalid <= 1'b1;
          vif.rid    <= ID_W'(rd_id[0]);
          vif.rdata  <= {4{$urandom}};
          vif.rresp  <= 2'b00;
          vif.rlast  <= (beat == rd_len[0]);
        end else begin
          vif.rvalid <= 1'b0;
        end
      end
    end
  endtask

  task automatic b_loop();
    int unsigned sent = 0;
    forever begin
      @(posedge ck.agent_clk);
      if (vif.bvalid && vif.bready) begin
        void'(wr_id.pop_front());
        void'(wr_due.pop_front());
        sent++;
      end
      if (!vif.bvalid || vif.bready) begin
        if ((wr_id.size() > 0) && (sent < wlast_seen) && (wr_due[0] <= cycle)) begin
          vif.bvalid <= 1'b1;
          vif.bid    <= ID_W'(wr_id[0]);
          vif.bresp  <= 2'b00;
        end else begin
          vif.bvalid <= 1'b0;
        end
      end
    end
  endtask

endclass
