// Top-level interface checker

module pst_top_sva #(
    parameter NUM_CORES = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [   3*NUM_CORES-1:0] lk_req_valid,
    input logic [   3*NUM_CORES-1:0] lk_req_ready,
    input logic [ 3*NUM_CORES*4-1:0] lk_req_id,
    input logic [3*NUM_CORES*48-1:0] lk_req_va,
    input logic [   3*NUM_CORES-1:0] lk_req_write,
    input logic [   3*NUM_CORES-1:0] lk_req_user,
    input logic [   3*NUM_CORES-1:0] lk_rsp_valid,
    input logic [ 3*NUM_CORES*4-1:0] lk_rsp_id,
    input logic [     NUM_CORES-1:0] lk_flush_valid,
    input logic [   3*NUM_CORES-1:0] lk_flush_ports,
    input logic [     NUM_CORES-1:0] inv_req_valid,
    input logic [     NUM_CORES-1:0] inv_req_ready,
    input logic [   NUM_CORES*4-1:0] inv_req_type,
    input logic [  NUM_CORES*48-1:0] inv_req_addr,
    input logic [  NUM_CORES*12-1:0] inv_req_tagid,
    input logic [  NUM_CORES*16-1:0] inv_req_vmid,
    input logic [     NUM_CORES-1:0] inv_done,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic [              11:0] apb_paddr,
    input logic [              31:0] apb_pwdata,
    input logic                      apb_pready,
    input logic [               3:0] m_axi_arid,
    input logic [              47:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic                      m_axi_arlock,
    input logic [               3:0] m_axi_arcache,
    input logic [               2:0] m_axi_arprot,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic                      m_axi_rready,
    input logic [               3:0] m_axi_awid,
    input logic [              47:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_awlock,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [             127:0] m_axi_wdata,
    input logic [              15:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic                      m_axi_bready,
    input logic                      err_irq
);
  localparam NUM_PORTS = 3 * NUM_CORES;

  // Everything quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_lk_ready : assert (lk_req_ready == 0);
      a_reset_lk_rsp : assert (lk_rsp_valid == 0);
      a_reset_inv_ready : assert (inv_req_ready == 0);
      a_reset_inv_done : assert (inv_done == 0);
      a_reset_apb : assert (!apb_pready);
      a_reset_axi :
      assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);
      a_reset_irq : assert (!err_irq);
    end
  end

  // Lookup and invalidation requests held until accepted
  genvar p, c;
  generate
    for (p = 0; p < NUM_PORTS; p++) begin : g_port
      a_lk_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          lk_req_valid[p] && !lk_req_ready[p] |=> lk_req_valid[p] &&
          $stable(
          lk_req_id[p*4+:4]
      ) && $stable(
          lk_req_va[p*48+:48]
      ) && $stable(
          lk_req_write[p]
      ) && $stable(
          lk_req_user[p]
      ));
    end

    // Answer only open IDs
    // An ID is open from its acceptance to its response or to a flush of its
    // port, and a lookup accepted in the flush cycle stays open. A response
    // in the flush cycle still answers the lookup it names.
    for (p = 0; p < NUM_PORTS; p++) begin : g_open
      logic [15:0] id_open;
      wire port_flush = lk_flush_valid[p/3] && lk_flush_ports[p];
      wire [3:0] req_id = lk_req_id[p*4+:4];
      wire [3:0] rsp_id = lk_rsp_id[p*4+:4];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          id_open <= '0;
        end else begin
          if (port_flush) id_open <= '0;
          else if (lk_rsp_valid[p]) id_open[rsp_id] <= 1'b0;
          if (lk_req_valid[p] && lk_req_ready[p]) id_open[req_id] <= 1'b1;
        end
      end

      a_rsp_open_id :
      assert property (@(posedge clk) disable iff (!rst_n) lk_rsp_valid[p] |-> id_open[rsp_id]);
    end

    for (c = 0; c < NUM_CORES; c++) begin : g_core
      logic inv_open;
      always @(posedge clk or negedge rst_n)
        if (!rst_n) inv_open <= 0;
        else if (inv_done[c]) inv_open <= 0;
        else if (inv_req_valid[c] && inv_req_ready[c]) inv_open <= 1;

      a_inv_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          inv_req_valid[c] && !inv_req_ready[c] |=> inv_req_valid[c] &&
          $stable(
          inv_req_type[c*4+:4]
      ) && $stable(
          inv_req_addr[c*48+:48]
      ) && $stable(
          inv_req_tagid[c*12+:12]
      ) && $stable(
          inv_req_vmid[c*16+:16]
      ));

      // Ready stays low from the cycle after acceptance through inv_done
      a_inv_ready_low_busy :
      assert property (@(posedge clk) disable iff (!rst_n) inv_open && !inv_done[c] |-> !inv_req_ready[c]);
      a_inv_ready_low_done :
      assert property (@(posedge clk) disable iff (!rst_n) inv_done[c] |-> !inv_req_ready[c]);
      a_inv_done_open :
      assert property (@(posedge clk) disable iff (!rst_n) inv_done[c] |-> inv_open);
      a_inv_done_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) inv_done[c] |=> !inv_done[c]);
    end
  endgenerate

  // AXI master channels
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlock
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));
  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 0 && m_axi_arsize == 3 && m_axi_arburst == 2'b01 &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b001 && m_axi_araddr[2:0] == 0);
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 0 && m_axi_awsize == 3 && m_axi_awburst == 2'b01 && m_axi_awlock &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b001 && m_axi_awaddr[2:0] == 0);
  a_w_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast && (m_axi_wstrb == 16'h00FF || m_axi_wstrb == 16'hFF00));

  // APB, zero wait states
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> apb_pready);
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable);
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));
endmodule

bind pst_top pst_top_sva #(
    .NUM_CORES(NUM_CORES)
) u_pst_top_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lk_req_valid(lk_req_valid),
    .lk_req_ready(lk_req_ready),
    .lk_req_id(lk_req_id),
    .lk_req_va(lk_req_va),
    .lk_req_write(lk_req_write),
    .lk_req_user(lk_req_user),
    .lk_rsp_valid(lk_rsp_valid),
    .lk_rsp_id(lk_rsp_id),
    .lk_flush_valid(lk_flush_valid),
    .lk_flush_ports(lk_flush_ports),
    .inv_req_valid(inv_req_valid),
    .inv_req_ready(inv_req_ready),
    .inv_req_type(inv_req_type),
    .inv_req_addr(inv_req_addr),
    .inv_req_tagid(inv_req_tagid),
    .inv_req_vmid(inv_req_vmid),
    .inv_done(inv_done),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pready(apb_pready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready(m_axi_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bready(m_axi_bready),
    .err_irq(err_irq)
);
