// Netlist reset from X

`timescale 1ns / 1ps

module tb_reset;

  parameter NUM_CORES = 2;
  parameter NUM_SLICES = 2;
  parameter NUM_WALKERS = 8;
  parameter IDLE_CYCLES = 3;
  parameter RESET_CYCLES = 5;
  parameter CHECK_CYCLES = 200;

  `include "pst_defs.vh"

  localparam NUM_PORTS = 3 * NUM_CORES;

  reg clk;
  reg rst_n;

  reg [NUM_PORTS-1:0] lk_req_valid;
  wire [NUM_PORTS-1:0] lk_req_ready;
  reg [NUM_PORTS*LK_ID_W-1:0] lk_req_id;
  reg [NUM_PORTS*VA_W-1:0] lk_req_va;
  reg [NUM_PORTS-1:0] lk_req_write;
  reg [NUM_PORTS-1:0] lk_req_user;
  wire [NUM_PORTS-1:0] lk_rsp_valid;
  wire [NUM_PORTS*LK_ID_W-1:0] lk_rsp_id;
  wire [NUM_PORTS*STATUS_W-1:0] lk_rsp_status;
  wire [NUM_PORTS*PA_W-1:0] lk_rsp_pa;
  wire [NUM_PORTS*SIZE_W-1:0] lk_rsp_size;
  wire [NUM_PORTS*MT_W-1:0] lk_rsp_memtype;
  wire [NUM_PORTS*PERM_W-1:0] lk_rsp_perm;
  wire [NUM_PORTS-1:0] lk_rsp_fault_stage;
  wire [NUM_PORTS*2-1:0] lk_rsp_fault_level;
  wire [NUM_PORTS*CAUSE_W-1:0] lk_rsp_fault_cause;
  wire [NUM_PORTS-1:0] lk_rsp_fault_table;
  wire [NUM_PORTS*VA_W-1:0] lk_rsp_fault_gva;
  wire [NUM_PORTS*PA_W-1:0] lk_rsp_fault_ipa;

  reg [NUM_CORES-1:0] inv_req_valid;
  wire [NUM_CORES-1:0] inv_req_ready;
  reg [NUM_CORES*INV_TYPE_W-1:0] inv_req_type;
  reg [NUM_CORES*VA_W-1:0] inv_req_addr;
  reg [NUM_CORES*TAGID_W-1:0] inv_req_tagid;
  reg [NUM_CORES*VMID_W-1:0] inv_req_vmid;
  wire [NUM_CORES-1:0] inv_done;

  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [11:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;

  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  reg m_axi_arready;
  reg [AXI_ID_W-1:0] m_axi_rid;
  reg [AXI_DATA_W-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  wire m_axi_rready;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [AXI_DATA_W-1:0] m_axi_wdata;
  wire [AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  reg m_axi_wready;
  reg [AXI_ID_W-1:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  wire m_axi_bready;

  wire err_irq;

  integer cycle;
  integer errors;
  integer checked;

  pst_top #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) dut (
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
      .lk_rsp_status(lk_rsp_status),
      .lk_rsp_pa(lk_rsp_pa),
      .lk_rsp_size(lk_rsp_size),
      .lk_rsp_memtype(lk_rsp_memtype),
      .lk_rsp_perm(lk_rsp_perm),
      .lk_rsp_fault_stage(lk_rsp_fault_stage),
      .lk_rsp_fault_level(lk_rsp_fault_level),
      .lk_rsp_fault_cause(lk_rsp_fault_cause),
      .lk_rsp_fault_table(lk_rsp_fault_table),
      .lk_rsp_fault_gva(lk_rsp_fault_gva),
      .lk_rsp_fault_ipa(lk_rsp_fault_ipa),
      .lk_flush_valid({NUM_CORES{1'b0}}),
      .lk_flush_ports({NUM_PORTS{1'b0}}),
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
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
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
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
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
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .err_irq(err_irq)
  );

  // Report one control output that holds an X or Z bit
  task check_known;
    input [8*16-1:0] name;
    input [NUM_PORTS-1:0] value;
    begin
      checked = checked + 1;
      if (^value === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("tb_reset: cycle %0d (%0s): %0s is %b", cycle, rst_n ? "after reset" : "in reset",
                   name, value);
      end
    end
  endtask

  task check_outputs;
    begin
      check_known("lk_req_ready", lk_req_ready);
      check_known("lk_rsp_valid", lk_rsp_valid);
      check_known("inv_req_ready", {{(NUM_PORTS - NUM_CORES) {1'b0}}, inv_req_ready});
      check_known("inv_done", {{(NUM_PORTS - NUM_CORES) {1'b0}}, inv_done});
      check_known("apb_pready", {{(NUM_PORTS - 1) {1'b0}}, apb_pready});
      check_known("apb_pslverr", {{(NUM_PORTS - 1) {1'b0}}, apb_pslverr});
      check_known("m_axi_arvalid", {{(NUM_PORTS - 1) {1'b0}}, m_axi_arvalid});
      check_known("m_axi_rready", {{(NUM_PORTS - 1) {1'b0}}, m_axi_rready});
      check_known("m_axi_awvalid", {{(NUM_PORTS - 1) {1'b0}}, m_axi_awvalid});
      check_known("m_axi_wvalid", {{(NUM_PORTS - 1) {1'b0}}, m_axi_wvalid});
      check_known("m_axi_wlast", {{(NUM_PORTS - 1) {1'b0}}, m_axi_wlast});
      check_known("m_axi_bready", {{(NUM_PORTS - 1) {1'b0}}, m_axi_bready});
      check_known("err_irq", {{(NUM_PORTS - 1) {1'b0}}, err_irq});
    end
  endtask

  always #5 clk = ~clk;

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
    errors = 0;
    checked = 0;

    // Hold every input idle
    lk_req_valid = 0;
    lk_req_id = 0;
    lk_req_va = 0;
    lk_req_write = 0;
    lk_req_user = 0;
    inv_req_valid = 0;
    inv_req_type = 0;
    inv_req_addr = 0;
    inv_req_tagid = 0;
    inv_req_vmid = 0;
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = 0;
    apb_pwdata = 0;
    apb_pstrb = 0;
    apb_pprot = 0;
    m_axi_arready = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    m_axi_rvalid = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    m_axi_bid = 0;
    m_axi_bresp = 0;
    m_axi_bvalid = 0;

    // Clock the netlist from X before reset
    $display("tb_reset: %0d cores, every flop and RAM word starts at X", NUM_CORES);
    repeat (IDLE_CYCLES) @(negedge clk);

    // Assert reset between edges and hold it
    rst_n = 1'b0;
    $display("tb_reset: rst_n low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs;
    end

    // Release reset and watch the outputs
    rst_n = 1'b1;
    $display("tb_reset: rst_n released, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs;
      if (cycle % 50 == 0) $display("tb_reset: cycle %0d, %0d unknown outputs so far", cycle, errors);
    end

    if (errors == 0)
      $display("NETLIST RESET PASSED: %0d checks, every control output known in and after reset",
               checked);
    else $display("NETLIST RESET FAILED: %0d of %0d checks found X or Z", errors, checked);
    $finish;
  end

endmodule
