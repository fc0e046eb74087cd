// AXI4 walker memory model

module pst_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,
    input  logic [  3:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);
  import pst_tb_pkg::*;

  typedef struct {
    bit [3:0]  id;
    bit [47:0] addr;
    bit        excl;
    longint    due;
    bit [63:0] data;
  } req_t;

  typedef struct {
    longint    cycle;
    bit        write;
    bit [3:0]  id;
    bit [47:0] addr;
    bit        excl;
  } addr_rec_t;

  pst_mem mem;

  // Latency and backpressure knobs
  int fixed_latency = 0;
  int min_latency = 2;
  int max_latency = 30;
  int ready_percent = 70;
  bit addr_hold = 0;

  // Knobs of the unit testbenches. At their defaults they draw no random number, so a
  // testbench that leaves them alone sees the same traffic for the same seed.
  bit ar_hold = 0;
  bit aw_hold = 0;
  int long_percent = 0;
  int long_latency = 300;
  int response_percent = 100;
  int lose_exclusive = 0;
  int exclusive_stall[bit [44:0]];
  bit [1:0] write_poison[bit [44:0]];

  // Statistics
  longint cycle = 0;
  int reads = 0;
  int writes = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  int protocol_errors = 0;
  int exclusive_writes = 0;
  int exclusive_fails = 0;
  int out_of_order = 0;

  // Every AR and AW handshake, with its cycle on the count of cycle above
  bit addr_log_on = 1;
  addr_rec_t addr_log[$];

  bit rd_busy[16];
  bit wr_busy[16];
  req_t rd_q[$];
  req_t aw_q[$];
  bit [127:0] w_q[$];
  bit [15:0] wstrb_q[$];
  req_t wr_q[$];

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic int latency();
    int base;
    if (fixed_latency > 0) return fixed_latency;
    base = min_latency + int'($urandom % (max_latency - min_latency + 1));
    if (long_percent > 0 && chance(long_percent))
      return long_latency + int'($urandom % (long_latency + 1));
    return base;
  endfunction

  // Present a due response, or now and then leave the channel idle
  function automatic bit respond();
    return response_percent >= 100 || chance(response_percent);
  endfunction

  // Word access for the testbench
  function automatic bit [63:0] read_word(bit [47:0] pa);
    return mem.peek(pa);
  endfunction

  function automatic void write_word(bit [47:0] pa, bit [63:0] value);
    mem.poke(pa, value, FMT_NONE);
  endfunction

  function void proto(string msg);
    protocol_errors++;
    $display("[%0t] AXI PROTOCOL ERROR: %s", $time, msg);
  endfunction

  // Oldest due request of each ID, one picked at random
  function automatic int pick(ref req_t q[$]);
    int cand[ $];
    bit seen[16];
    for (int i = 0; i < 16; i++) seen[i] = 0;
    foreach (q[i]) begin
      if (seen[q[i].id]) continue;
      seen[q[i].id] = 1;
      if (q[i].due <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      rid <= 0;
      rdata <= 0;
      rresp <= 0;
      rlast <= 0;
      bid <= 0;
      bresp <= 0;
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      wstrb_q.delete();
      wr_q.delete();
      outstanding = 0;
      for (int i = 0; i < 16; i++) begin
        rd_busy[i] = 0;
        wr_busy[i] = 0;
      end
      if (mem != null) mem.clear_monitor();
    end else begin
      int idx;
      bit r_free, b_free;
      req_t req;
      bit [63:0] value;
      bit [1:0] resp;
      cycle++;
      if (rvalid && rready) rd_busy[rid] = 0;
      if (bvalid && bready) wr_busy[bid] = 0;

      // Read address
      if (arvalid && arready) begin
        if (arlen != 0 || arsize != 3 || arburst != 2'b01 || araddr[2:0] != 0)
          proto($sformatf("AR len=%0d size=%0d burst=%0d addr=%h", arlen, arsize, arburst, araddr));
        if (rd_busy[arid]) proto($sformatf("AR ID %0d reused while a read is outstanding", arid));
        rd_busy[arid] = 1;
        if (addr_log_on) addr_log.push_back('{cycle, 1'b0, arid, araddr, arlock});
        req.id = arid;
        req.addr = araddr;
        req.excl = arlock;
        req.due = cycle + latency();
        if (mem.stall.exists(araddr[47:3])) begin
          req.due += mem.stall[araddr[47:3]];
          mem.log_event(EVENT_STALL, araddr[47:3]);
        end
        if (arlock && exclusive_stall.exists(araddr[47:3])) begin
          req.due += exclusive_stall[araddr[47:3]];
          mem.log_event(EVENT_STALL, araddr[47:3]);
        end
        rd_q.push_back(req);
        reads++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Read data, taken from memory when the beat is presented
      r_free = !rvalid || rready;
      if (rvalid && rready) outstanding--;
      if (r_free) begin
        idx = respond() ? pick(rd_q) : -1;
        if (idx >= 0) begin
          if (idx != 0) out_of_order++;
          req = rd_q[idx];
          rd_q.delete(idx);
          resp = mem.axi_read(req.id, req.addr, req.excl, value);
          rvalid <= 1;
          rid <= req.id;
          rresp <= resp;
          rlast <= 1;
          rdata <= req.addr[3] ? {value, {$urandom, $urandom}} : {{$urandom, $urandom}, value};
        end else rvalid <= 0;
      end

      // Write address and data
      if (awvalid && awready) begin
        if (awlen != 0 || awsize != 3 || awburst != 2'b01 || awaddr[2:0] != 0)
          proto($sformatf("AW len=%0d size=%0d burst=%0d addr=%h", awlen, awsize, awburst, awaddr));
        if (wr_busy[awid]) proto($sformatf("AW ID %0d reused while a write is outstanding", awid));
        wr_busy[awid] = 1;
        if (addr_log_on) addr_log.push_back('{cycle, 1'b1, awid, awaddr, awlock});
        req.id = awid;
        req.addr = awaddr;
        req.excl = awlock;
        req.due = 0;
        aw_q.push_back(req);
      end
      if (wvalid && wready) begin
        if (!wlast) proto("W without WLAST");
        w_q.push_back(wdata);
        wstrb_q.push_back(wstrb);
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        bit [127:0] beat;
        bit [ 15:0] strobe;
        beat = w_q.pop_front();
        strobe = wstrb_q.pop_front();
        req = aw_q.pop_front();
        if (strobe != (req.addr[3] ? 16'hFF00 : 16'h00FF))
          proto($sformatf("WSTRB %h for addr %h", strobe, req.addr));
        req.data = req.addr[3] ? beat[127:64] : beat[63:0];
        req.due  = cycle + latency();
        wr_q.push_back(req);
        writes++;
      end

      // Write response, memory updated when the response is chosen
      b_free = !bvalid || bready;
      if (b_free) begin
        idx = respond() ? pick(wr_q) : -1;
        if (idx >= 0) begin
          req = wr_q[idx];
          wr_q.delete(idx);

          // Refuse a write-poisoned word without touching it
          if (write_poison.exists(req.addr[47:3])) begin
            resp = write_poison[req.addr[47:3]];
            mem.resv_valid[req.id] = 0;
            mem.log_event(EVENT_BUS_ERROR, req.addr[47:3]);
          end else begin
            if (req.excl && lose_exclusive > 0) begin
              lose_exclusive--;
              mem.resv_valid[req.id] = 0;
            end
            resp = mem.axi_write(req.id, req.addr, req.excl, req.data);
          end
          if (req.excl && resp == AXI_EXOKAY) exclusive_writes++;
          if (req.excl && resp == AXI_OKAY) exclusive_fails++;
          bvalid <= 1;
          bid <= req.id;
          bresp <= resp;
        end else bvalid <= 0;
      end

      arready <= chance(ready_percent) && !addr_hold && !ar_hold;
      awready <= chance(ready_percent) && !addr_hold && !aw_hold;
      wready  <= chance(ready_percent);
    end
  end

  // Address handshakes to one 8-byte word from a cycle on
  function automatic int addr_count(bit [47:0] addr, longint from_cycle, bit write = 0);
    int n = 0;
    for (int k = addr_log.size() - 1; k >= 0 && addr_log[k].cycle >= from_cycle; k--)
      if (addr_log[k].addr[47:3] == addr[47:3] && addr_log[k].write == write) n++;
    return n;
  endfunction

  // Cycle of the last address handshake, of any address, from a cycle on, or -1
  function automatic longint addr_last(longint from_cycle);
    return addr_log.size() > 0 && addr_log[$].cycle >= from_cycle ? addr_log[$].cycle : -1;
  endfunction

  function int pending();
    return rd_q.size() + wr_q.size() + aw_q.size() + w_q.size();
  endfunction
endmodule
