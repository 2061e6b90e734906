// =============================================================================
// nas_tb_regs.svh : register port driver and checks
// =============================================================================

  class nas_reg_op;
    bit        write;
    bit [7:0]  addr;
    bit [63:0] wdata;
    bit        done;
    bit [63:0] rdata;
    longint    at;
    bit        poll;
  endclass

  class nas_regs;
    virtual nas_lsu_if vif;
    nas_knobs          knobs;
    nas_stats          stats;

    nas_reg_op         queue[$];
    nas_reg_op         drv;
    nas_reg_op         inflight;

    // per-cycle SQ comparison counts read from the counters
    bit [63:0]         poll_last[PIPES];
    longint            poll_last_at[PIPES];
    longint            poll_max[PIPES];
    longint            poll_samples[PIPES];

    function new(virtual nas_lsu_if v, nas_knobs k, nas_stats s);
      vif   = v;
      knobs = k;
      stats = s;
      for (int p = 0; p < PIPES; p++) begin
        poll_max[p]     = 0;
        poll_samples[p] = 0;
      end
      reset();
    endfunction

    function void reset();
      queue.delete();
      drv      = null;
      inflight = null;
      for (int p = 0; p < PIPES; p++) poll_last_at[p] = -10;
    endfunction

    function nas_reg_op read(bit [7:0] addr);
      nas_reg_op r;
      r      = new();
      r.addr = addr;
      queue.push_back(r);
      return r;
    endfunction

    function nas_reg_op write(bit [7:0] addr, bit [63:0] data);
      nas_reg_op r;
      r       = new();
      r.write = 1'b1;
      r.addr  = addr;
      r.wdata = data;
      queue.push_back(r);
      return r;
    endfunction

    function bit idle();
      return queue.size() == 0 && (drv == null || drv.poll) && (inflight == null || inflight.poll);
    endfunction

    function void drive();
      vif.reg_req_valid = 1'b0;
      vif.reg_req_write = 1'($urandom());
      vif.reg_req_addr  = 8'($urandom());
      vif.reg_req_wdata = rand64();
      if (drv == null && queue.size() != 0) drv = queue.pop_front();
      if (drv == null && knobs.poll_sq_cmp) begin
        drv      = new();
        drv.poll = 1'b1;
        drv.addr = ((cycle / 64) % 2 == 0) ? REG_CNT_SQ_CMP0 : REG_CNT_SQ_CMP1;
      end
      if (drv == null) return;
      vif.reg_req_valid = 1'b1;
      vif.reg_req_write = drv.write;
      vif.reg_req_addr  = drv.addr;
      vif.reg_req_wdata = drv.write ? drv.wdata : rand64();
    endfunction

    function void sample();
      if (vif.reg_resp_valid !== (inflight != null))
        fail($sformatf("reg_resp_valid is %b, expected %b", vif.reg_resp_valid,
                       inflight != null));
      else if (inflight != null) begin
        inflight.done  = 1'b1;
        inflight.rdata = vif.reg_resp_rdata;
        if (inflight.write && vif.reg_resp_rdata !== 64'h0)
          fail($sformatf("write response carries data %h", vif.reg_resp_rdata));
        if (inflight.poll) take_poll(inflight);
      end
      inflight = null;
      if (vif.reg_req_ready !== 1'b0 && vif.reg_req_ready !== 1'b1) fail("reg_req_ready is unknown");
      if (drv != null && vif.reg_req_ready === 1'b1) begin
        drv.at   = cycle;
        inflight = drv;
        drv      = null;
        stats.bump("reg_access");
      end else if (drv != null && drv.poll) begin
        drv = null;
      end
    endfunction

    // Two reads of one counter in consecutive cycles differ by the
    // comparisons of exactly one cycle.
    function void take_poll(nas_reg_op r);
      int p;
      p = (r.addr == REG_CNT_SQ_CMP0) ? 0 : 1;
      if (poll_last_at[p] == r.at - 1) begin
        longint delta;
        delta = longint'(r.rdata - poll_last[p]);
        poll_samples[p]++;
        if (delta > poll_max[p]) poll_max[p] = delta;
        if (delta > 1)
          fail($sformatf("CNT_SQ_CMP%0d rose by %0d in one cycle (at most one comparison per pipe)",
                         p, delta));
      end
      poll_last[p]    = r.rdata;
      poll_last_at[p] = r.at;
    endfunction
  endclass
