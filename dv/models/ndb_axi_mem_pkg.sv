// Host buffer memory, AXI4 write-only slave

package ndb_axi_mem_pkg;
  import ndb_tb_common_pkg::*;

  localparam int unsigned RESP_OKAY = 0;
  localparam int unsigned RESP_EXOKAY = 1;
  localparam int unsigned RESP_SLVERR = 2;
  localparam int unsigned RESP_DECERR = 3;

  class ndb_axi_mem;
    virtual ndb_tb_axi_if vif;
    ndb_rng rng;

    // Knobs
    int unsigned aw_stall_per_mille;
    int unsigned w_stall_per_mille;
    int unsigned b_stall_per_mille;
    int unsigned b_delay_max;
    int unsigned poison[bit [63:0]];  // 16-byte block address, response to give

    // State
    byte unsigned mem[bit [63:0]];
    ndb_axi_burst aw_queue[$];
    bit [127:0] w_data[$];
    bit [15:0] w_strb[$];
    bit w_last[$];
    ndb_axi_burst b_queue[$];
    longint b_ready_time[$];
    ndb_axi_burst offered;
    ndb_axi_burst done[$];
    string errors[$];
    int unsigned bursts_seen;
    int unsigned beats_seen;

    function new(virtual ndb_tb_axi_if axi_vif, int unsigned seed);
      vif = axi_vif;
      rng = new(seed ^ 32'h4158_4921);
      aw_stall_per_mille = 0;
      w_stall_per_mille = 0;
      b_stall_per_mille = 0;
      b_delay_max = 8;
      bursts_seen = 0;
      beats_seen = 0;
      reset_state();
    endfunction

    function void reset_state();
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      b_queue.delete();
      b_ready_time.delete();
      offered = null;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    function bit idle();
      return aw_queue.size() == 0 && w_data.size() == 0 && b_queue.size() == 0 && offered == null;
    endfunction

    // Poison one 16-byte block, so that the next burst touching it gets an error response
    function void add_poison(bit [63:0] addr, int unsigned resp = RESP_SLVERR);
      poison[{addr[63:4], 4'h0}] = resp;
    endfunction

    function byte unsigned read_byte(bit [63:0] addr);
      return mem.exists(addr) ? mem[addr] : 8'h00;
    endfunction

    function bit written(bit [63:0] addr);
      return mem.exists(addr);
    endfunction

    // Pair address and data once a whole burst of data is in
    function void match_bursts(longint now);
      while (aw_queue.size() != 0 && w_data.size() > aw_queue[0].len) begin
        ndb_axi_burst burst = aw_queue.pop_front();
        burst.resp = RESP_OKAY;
        for (int unsigned k = 0; k <= burst.len; k++) begin
          bit [63:0] beat_addr = burst.addr + 64'(16 * k);
          bit [127:0] data = w_data.pop_front();
          bit [15:0] strb = w_strb.pop_front();
          bit last = w_last.pop_front();
          if (last != (k == burst.len))
            error($sformatf(
                  "WLAST %0d on beat %0d of a %0d-beat burst at %h",
                  last,
                  k,
                  burst.len + 1,
                  burst.addr
                  ));
          if (strb == 0) error($sformatf("beat %0d at %h has no strobe", k, beat_addr));
          burst.data.push_back(data);
          burst.strb.push_back(strb);
          if (poison.exists(beat_addr)) begin
            burst.resp = poison[beat_addr];
            poison.delete(beat_addr);
          end
        end
        if (burst.resp == RESP_OKAY) begin
          foreach (burst.data[k]) begin
            for (int b = 0; b < 16; b++) begin
              if (burst.strb[k][b]) mem[burst.addr+64'(16*k+b)] = burst.data[k][8*b+:8];
            end
          end
        end
        b_queue.push_back(burst);
        b_ready_time.push_back(now + rng.range(1, b_delay_max));
      end
    endfunction

    // One clock edge: sample what the block did, then drive the next cycle,
    // whose reset level next_rst_n gives
    task step(longint now, bit next_rst_n);
      if (!vif.rst_n) reset_state();
      else observe(now);
      if (!next_rst_n) begin
        vif.awready <= 0;
        vif.wready  <= 0;
        vif.bvalid  <= 0;
        return;
      end

      // Offer the next write response
      if (offered == null) begin
        if (b_queue.size() != 0 && b_ready_time[0] <= now && !rng.chance(b_stall_per_mille)) begin
          offered = b_queue.pop_front();
          void'(b_ready_time.pop_front());
          vif.bvalid <= 1;
          vif.bid <= 0;
          vif.bresp <= 2'(offered.resp);
        end else begin
          vif.bvalid <= 0;
        end
      end

      vif.awready <= !rng.chance(aw_stall_per_mille);
      vif.wready  <= !rng.chance(w_stall_per_mille);
    endtask

    task observe(longint now);

      // Address channel
      if (vif.awvalid && vif.awready) begin
        ndb_axi_burst burst = new();
        burst.addr = vif.awaddr;
        burst.len = vif.awlen;
        burst.time_aw = now;
        bursts_seen++;
        if (vif.awid != 0) error($sformatf("AWID %0d", vif.awid));
        if (vif.awsize != 3'd4) error($sformatf("AWSIZE %0d", vif.awsize));
        if (vif.awburst != 2'b01) error($sformatf("AWBURST %0d", vif.awburst));
        if (vif.awcache != 4'b0011) error($sformatf("AWCACHE %b", vif.awcache));
        if (vif.awprot != 3'b000) error($sformatf("AWPROT %b", vif.awprot));
        if (vif.awlen > 15) error($sformatf("burst of %0d beats at %h", vif.awlen + 1, vif.awaddr));
        if (vif.awaddr[3:0] != 0) error($sformatf("unaligned burst address %h", vif.awaddr));
        if ({1'b0, vif.awaddr[11:0]} + 13'(16 * (int'(vif.awlen) + 1)) > 13'h1000)
          error($sformatf("burst at %h of %0d beats crosses 4 KiB", vif.awaddr, vif.awlen + 1));
        aw_queue.push_back(burst);
      end

      // Data channel
      if (vif.wvalid && vif.wready) begin
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
        w_last.push_back(vif.wlast);
        beats_seen++;
      end
      match_bursts(now);

      // Response channel
      if (vif.bvalid && vif.bready) begin
        offered.time_b = now;
        done.push_back(offered);
        offered = null;
      end
    endtask

  endclass

endpackage
