// Register block testbench

`timescale 1ns / 1ps

module tb_csr;

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"
  `include "pst_csr_map.vh"

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire [NUM_CORES*CTX_W-1:0] core_ctx;
  wire [CSR_TIMEOUT_W-1:0] walk_timeout;
  wire [CSR_RETRY_W-1:0] retry_limit;
  wire [CSR_SCRUB_W-1:0] scrub_interval;
  wire scrub_en;
  wire [7:0] irq_enable;
  wire [7:0] irq_clear;
  wire log_clear;
  wire [7:0] count_clear;
  wire cancel_clear;
  wire ras_valid;
  wire [RASE_W-1:0] ras_event;

  reg [7:0] ras_irq_status;
  reg ras_log_valid;
  reg ras_log_overflow;
  reg [2:0] ras_log_class;
  reg [2:0] ras_log_src;
  reg [2:0] ras_log_core;
  reg [47:0] ras_log_addr;
  reg [8*32-1:0] ras_counts;
  reg [31:0] ras_cancel_count;

  pst_csr #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(psel),
      .apb_penable(penable),
      .apb_pwrite(pwrite),
      .apb_paddr(paddr),
      .apb_pwdata(pwdata),
      .apb_pstrb(pstrb),
      .apb_pprot(pprot),
      .apb_prdata(prdata),
      .apb_pready(pready),
      .apb_pslverr(pslverr),
      .csr_core_ctx(core_ctx),
      .csr_walk_timeout(walk_timeout),
      .csr_retry_limit(retry_limit),
      .csr_scrub_interval(scrub_interval),
      .csr_scrub_en(scrub_en),
      .csr_irq_enable(irq_enable),
      .csr_irq_clear(irq_clear),
      .csr_log_clear(log_clear),
      .csr_count_clear(count_clear),
      .csr_cancel_clear(cancel_clear),
      .csr_ras_valid(ras_valid),
      .csr_ras_event(ras_event),
      .ras_irq_status(ras_irq_status),
      .ras_log_valid(ras_log_valid),
      .ras_log_overflow(ras_log_overflow),
      .ras_log_class(ras_log_class),
      .ras_log_src(ras_log_src),
      .ras_log_core(ras_log_core),
      .ras_log_addr(ras_log_addr),
      .ras_counts(ras_counts),
      .ras_cancel_count(ras_cancel_count)
  );

  bind pst_csr pst_apb_sva u_apb_sva (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  always #1 clk = ~clk;

  // Register model, written from the register description
  reg model_scrub_en;
  reg [19:0] model_timeout;
  reg [7:0] model_retry;
  reg [15:0] model_scrub;
  reg [7:0] model_irq_enable;
  reg [1:0] model_mode[NUM_CORES];
  reg [15:0] act_vmid[NUM_CORES];
  reg [11:0] act_pcid[NUM_CORES];
  reg [11:0] act_asid[NUM_CORES];
  reg [35:0] act_groot[NUM_CORES];
  reg [35:0] act_hroot[NUM_CORES];
  reg [35:0] act_s2root[NUM_CORES];
  reg [15:0] sh_vmid[NUM_CORES];
  reg [11:0] sh_pcid[NUM_CORES];
  reg [11:0] sh_asid[NUM_CORES];
  reg [35:0] sh_groot[NUM_CORES];
  reg [35:0] sh_hroot[NUM_CORES];
  reg [35:0] sh_s2root[NUM_CORES];

  // Pulses expected in the cycle after a transfer
  reg [7:0] exp_irq_clear;
  reg exp_log_clear;
  reg [7:0] exp_count_clear;
  reg exp_cancel_clear;
  reg exp_ras_valid;
  reg [11:0] exp_ras_addr;
  integer exp_pulse_index;
  integer neg_count;

  integer errors;
  integer seed;
  integer transfers;
  integer error_transfers;
  string test_name;

  task automatic fail(input string message);
    $display("ERROR @%0t: %s", $time, message);
    errors++;
  endtask

  // Model access classification
  function automatic bit core_block(input [11:0] addr, output integer core, output [5:0] offset);
    core = 0;
    offset = addr[5:0];
    core_block = 1'b0;
    if (addr >= 12'h100 && addr < 12'h100 + NUM_CORES * 12'h40) begin
      core = (addr - 12'h100) / 12'h40;
      core_block = 1'b1;
    end
  endfunction

  function automatic bit model_mapped(input [11:0] addr);
    integer core;
    reg [5:0] offset;
    model_mapped = 1'b0;
    if (addr[1:0] != 2'b00) model_mapped = 1'b0;
    else if (addr inside {12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024,
                          12'h030, 12'h034, 12'h038, 12'h03C})
      model_mapped = 1'b1;
    else if (addr >= 12'h040 && addr <= 12'h05C) model_mapped = 1'b1;
    else if (addr == 12'h060) model_mapped = 1'b1;
    else if (core_block(addr, core, offset)) model_mapped = (offset <= 6'h28);
  endfunction

  function automatic bit model_read_only(input [11:0] addr);
    model_read_only = addr inside {12'h000, 12'h004, 12'h030, 12'h034, 12'h038};
  endfunction

  function automatic bit model_bad_value(input [11:0] addr, input [31:0] data);
    integer core;
    reg [5:0] offset;
    model_bad_value = 1'b0;
    case (addr)
      12'h008: model_bad_value = data[31:1] != 0;
      12'h00C: model_bad_value = data[31:20] != 0;
      12'h010: model_bad_value = data[31:8] != 0;
      12'h014: model_bad_value = data[31:16] != 0 || data[15:0] == 0;
      12'h020, 12'h024: model_bad_value = data[31:8] != 0;
      12'h03C: model_bad_value = data[31:1] != 0;
      default: begin
        if (core_block(addr, core, offset)) begin
          case (offset)
            6'h00: model_bad_value = data[31:2] != 0 || data[1:0] == 2'd3;
            6'h04: model_bad_value = data[31:16] != 0;
            6'h08, 6'h0C: model_bad_value = data[31:12] != 0;
            6'h10, 6'h18, 6'h20: model_bad_value = data[11:0] != 0;
            6'h14, 6'h1C, 6'h24: model_bad_value = data[31:16] != 0;
            6'h28: model_bad_value = data[31:1] != 0;
            default: model_bad_value = 1'b0;
          endcase
        end
      end
    endcase
  endfunction

  function automatic [31:0] model_read(input [11:0] addr);
    integer core;
    reg [5:0] offset;
    model_read = 32'd0;
    case (addr)
      12'h000: model_read = 32'h5053_5401;
      12'h004: model_read = {8'd0, 8'(NUM_WALKERS), 8'(NUM_SLICES), 8'(NUM_CORES)};
      12'h008: model_read = {31'd0, model_scrub_en};
      12'h00C: model_read = {12'd0, model_timeout};
      12'h010: model_read = {24'd0, model_retry};
      12'h014: model_read = {16'd0, model_scrub};
      12'h020: model_read = {24'd0, ras_irq_status};
      12'h024: model_read = {24'd0, model_irq_enable};
      12'h030: begin
        model_read = {
          17'd0,
          ras_log_core,
          1'b0,
          ras_log_src,
          1'b0,
          ras_log_class,
          2'b00,
          ras_log_overflow,
          ras_log_valid
        };
      end
      12'h034: model_read = ras_log_addr[31:0];
      12'h038: model_read = {16'd0, ras_log_addr[47:32]};
      12'h060: model_read = ras_cancel_count;
      default: begin
        if (addr >= 12'h040 && addr <= 12'h05C) model_read = ras_counts[(addr-12'h040)/4*32+:32];
        else if (core_block(addr, core, offset)) begin
          case (offset)
            6'h00:   model_read = {30'd0, model_mode[core]};
            6'h04:   model_read = {16'd0, sh_vmid[core]};
            6'h08:   model_read = {20'd0, sh_pcid[core]};
            6'h0C:   model_read = {20'd0, sh_asid[core]};
            6'h10:   model_read = {sh_groot[core][19:0], 12'd0};
            6'h14:   model_read = {16'd0, sh_groot[core][35:20]};
            6'h18:   model_read = {sh_hroot[core][19:0], 12'd0};
            6'h1C:   model_read = {16'd0, sh_hroot[core][35:20]};
            6'h20:   model_read = {sh_s2root[core][19:0], 12'd0};
            6'h24:   model_read = {16'd0, sh_s2root[core][35:20]};
            default: model_read = 32'd0;
          endcase
        end
      end
    endcase
  endfunction

  task automatic model_write(input [11:0] addr, input [31:0] data);
    integer core;
    reg [5:0] offset;
    case (addr)
      12'h008: model_scrub_en = data[0];
      12'h00C: model_timeout = data[19:0];
      12'h010: model_retry = data[7:0];
      12'h014: model_scrub = data[15:0];
      12'h020: exp_irq_clear = data[7:0];
      12'h024: model_irq_enable = data[7:0];
      12'h03C: exp_log_clear = data[0];
      12'h060: exp_cancel_clear = 1'b1;
      default: begin
        if (addr >= 12'h040 && addr <= 12'h05C) exp_count_clear[(addr-12'h040)/4] = 1'b1;
        else if (core_block(addr, core, offset)) begin
          case (offset)
            6'h00:   model_mode[core] = data[1:0];
            6'h04:   sh_vmid[core] = data[15:0];
            6'h08:   sh_pcid[core] = data[11:0];
            6'h0C:   sh_asid[core] = data[11:0];
            6'h10:   sh_groot[core][19:0] = data[31:12];
            6'h14:   sh_groot[core][35:20] = data[15:0];
            6'h18:   sh_hroot[core][19:0] = data[31:12];
            6'h1C:   sh_hroot[core][35:20] = data[15:0];
            6'h20:   sh_s2root[core][19:0] = data[31:12];
            6'h24:   sh_s2root[core][35:20] = data[15:0];
            6'h28: begin
              if (data[0]) begin
                act_vmid[core]   = sh_vmid[core];
                act_pcid[core]   = sh_pcid[core];
                act_asid[core]   = sh_asid[core];
                act_groot[core]  = sh_groot[core];
                act_hroot[core]  = sh_hroot[core];
                act_s2root[core] = sh_s2root[core];
              end
            end
            default: ;
          endcase
        end
      end
    endcase
  endtask

  // Expected context record of a core
  function automatic [CTX_W-1:0] model_ctx(input integer core);
    reg host;
    host = (model_mode[core] == 2'd0);
    model_ctx = {
      (model_mode[core] == 2'd1) ? act_s2root[core] : 36'd0,
      host ? act_hroot[core] : act_groot[core],
      host ? act_asid[core] : act_pcid[core],
      host ? 16'd0 : act_vmid[core],
      model_mode[core]
    };
  endfunction

  task automatic model_reset();
    integer core;
    model_scrub_en = 1'b1;
    model_timeout = 20'd65536;
    model_retry = 8'd16;
    model_scrub = 16'd1024;
    model_irq_enable = 8'd0;
    for (core = 0; core < NUM_CORES; core++) begin
      model_mode[core] = 2'd0;
      act_vmid[core] = 0;
      act_pcid[core] = 0;
      act_asid[core] = 0;
      act_groot[core] = 0;
      act_hroot[core] = 0;
      act_s2root[core] = 0;
      sh_vmid[core] = 0;
      sh_pcid[core] = 0;
      sh_asid[core] = 0;
      sh_groot[core] = 0;
      sh_hroot[core] = 0;
      sh_s2root[core] = 0;
    end
    exp_pulse_index = -1;
  endtask

  // Compare outputs with the model at every falling edge
  always @(negedge clk) begin
    integer core;
    if (rst_n) begin
      for (core = 0; core < NUM_CORES; core++) begin
        if (core_ctx[core*CTX_W+:CTX_W] !== model_ctx(core)) begin
          fail(
              $sformatf(
              "core %0d context %h, expected %h", core, core_ctx[core*CTX_W+:CTX_W], model_ctx(core)
              ));
        end
      end
      if (walk_timeout !== model_timeout || retry_limit !== model_retry || scrub_interval !== model_scrub ||
          scrub_en !== model_scrub_en || irq_enable !== model_irq_enable) begin
        fail("configuration outputs differ from the model");
      end
      if (neg_count == exp_pulse_index) begin
        if (irq_clear !== exp_irq_clear || log_clear !== exp_log_clear || count_clear !== exp_count_clear ||
            cancel_clear !== exp_cancel_clear) begin
          fail($sformatf(
               "clear pulses %h %b %h %b, expected %h %b %h %b",
               irq_clear,
               log_clear,
               count_clear,
               cancel_clear,
               exp_irq_clear,
               exp_log_clear,
               exp_count_clear,
               exp_cancel_clear
               ));
        end
        if (ras_valid !== exp_ras_valid) fail("error event pulse missing or unexpected");
        if (ras_valid && (ras_event[2:0] != RAS_APB || ras_event[5:3] != 3'd0 ||
                          ras_event[53:6] != {36'd0, exp_ras_addr})) begin
          fail($sformatf("error event %h for address %h", ras_event, exp_ras_addr));
        end
      end else if (irq_clear !== 0 || log_clear !== 0 || count_clear !== 0 || cancel_clear !== 0 ||
                   ras_valid !== 0) begin
        fail("pulse outside the cycle after a transfer");
      end
    end
    neg_count++;
  end

  // One APB transfer, checked against the model
  task automatic apb_transfer(input bit write, input [11:0] addr, input [31:0] data,
                              input [3:0] strb, input [2:0] prot, output [31:0] rdata,
                              output bit error);
    bit exp_error;
    reg [31:0] exp_data;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = prot;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    if (pready !== 1'b1) fail("PREADY low in the access phase");
    rdata = prdata;
    error = pslverr;
    exp_error = !model_mapped(addr) || !prot[0] ||
        (write && (model_read_only(addr) || strb != 4'hF || model_bad_value(addr, data)));
    exp_data = model_read(addr);
    @(posedge clk);
    transfers++;
    if (error !== exp_error) begin
      fail($sformatf(
           "%s %h data %h strb %h prot %b: PSLVERR %b, expected %b",
           write ? "write" : "read",
           addr,
           data,
           strb,
           prot,
           error,
           exp_error
           ));
    end
    if (!write && !exp_error && rdata !== exp_data) begin
      fail($sformatf("read %h returned %h, expected %h", addr, rdata, exp_data));
    end
    exp_irq_clear = 0;
    exp_log_clear = 0;
    exp_count_clear = 0;
    exp_cancel_clear = 0;
    exp_ras_valid = exp_error;
    exp_ras_addr = addr;
    if (write && !exp_error) model_write(addr, data);
    if (exp_error) error_transfers++;
    exp_pulse_index = neg_count;
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input [11:0] addr, input [31:0] data);
    reg [31:0] rdata;
    bit error;
    apb_transfer(1'b1, addr, data, 4'hF, 3'b001, rdata, error);
  endtask

  task automatic apb_read(input [11:0] addr, output [31:0] rdata);
    bit error;
    apb_transfer(1'b0, addr, 32'd0, 4'h0, 3'b001, rdata, error);
  endtask

  // Read every mapped register and compare with the model
  task automatic read_all();
    integer addr;
    reg [31:0] rdata;
    for (addr = 0; addr < 12'h100 + NUM_CORES * 12'h40; addr += 4) begin
      if (model_mapped(12'(addr))) apb_read(12'(addr), rdata);
    end
  endtask

  // Drive the error collector's outputs with fresh values
  task automatic shuffle_ras();
    integer index;
    @(negedge clk);
    ras_irq_status = 8'($urandom);
    ras_log_valid = 1'($urandom);
    ras_log_overflow = 1'($urandom);
    ras_log_class = 3'($urandom);
    ras_log_src = 3'($urandom);
    ras_log_core = 3'($urandom);
    ras_log_addr = {$urandom, $urandom};
    for (index = 0; index < 8; index++) ras_counts[index*32+:32] = $urandom;
    ras_cancel_count = $urandom;
  endtask

  function automatic [31:0] random_value(input [11:0] addr);
    integer roll;
    roll = $urandom_range(99);
    random_value = $urandom;
    if (roll < 70) begin
      case (addr[5:0])
        6'h00: random_value = $urandom_range(2);
        6'h04: random_value = 32'($urandom_range(16'hFFFF));
        6'h08, 6'h0C: random_value = 32'($urandom_range(12'hFFF));
        6'h10, 6'h18, 6'h20: random_value = {$urandom, 12'h000} & 32'hFFFF_F000;
        6'h14, 6'h1C, 6'h24: random_value = 32'($urandom_range(16'hFFFF));
        6'h28: random_value = 32'($urandom_range(1));
        default: random_value = 32'($urandom_range(1));
      endcase
      if (addr < 12'h100) begin
        case (addr)
          12'h00C: random_value = 32'($urandom_range(20'hFFFFF));
          12'h010, 12'h020, 12'h024: random_value = 32'($urandom_range(8'hFF));
          12'h014: random_value = 32'($urandom_range(16'hFFFF));
          default: random_value = 32'($urandom_range(1));
        endcase
      end
    end
  endfunction

  // Reset values
  task automatic test_reset_values();
    $display("reset values of every register");
    read_all();
    shuffle_ras();
    read_all();
  endtask

  // Every PSLVERR case, each followed by a full comparison
  task automatic test_errors();
    integer addr;
    integer core;
    reg [31:0] rdata;
    bit error;
    $display("PSLVERR cases");

    // Unmapped and misaligned addresses
    for (addr = 0; addr < 4096; addr += 4) begin
      if (!model_mapped(12'(addr))) begin
        apb_transfer(1'b1, 12'(addr), $urandom, 4'hF, 3'b001, rdata, error);
        apb_transfer(1'b0, 12'(addr), 0, 4'h0, 3'b001, rdata, error);
      end
    end
    for (addr = 0; addr < 64; addr++) begin
      apb_transfer(1'b1, 12'(addr * 4 + 1 + (addr % 3)), 32'h1, 4'hF, 3'b001, rdata, error);
      apb_transfer(1'b0, 12'(addr * 4 + 1 + (addr % 3)), 0, 4'h0, 3'b001, rdata, error);
    end
    read_all();

    // Read-only registers
    foreach (addr_ro[index])
      apb_transfer(1'b1, addr_ro[index], $urandom, 4'hF, 3'b001, rdata, error);

    // Reserved bits and reserved values
    apb_write(12'h008, 32'h2);
    apb_write(12'h00C, 32'h0010_0000);
    apb_write(12'h010, 32'h100);
    apb_write(12'h014, 32'h1_0000);
    apb_write(12'h014, 32'h0);
    apb_write(12'h020, 32'h100);
    apb_write(12'h024, 32'h8000_0000);
    apb_write(12'h03C, 32'h2);
    for (core = 0; core < NUM_CORES; core++) begin
      apb_write(12'(12'h100 + core * 12'h40), 32'h3);
      apb_write(12'(12'h100 + core * 12'h40), 32'h4);
      apb_write(12'(12'h104 + core * 12'h40), 32'h1_0000);
      apb_write(12'(12'h108 + core * 12'h40), 32'h1000);
      apb_write(12'(12'h10C + core * 12'h40), 32'h8000_0000);
      apb_write(12'(12'h110 + core * 12'h40), 32'h0000_1001);
      apb_write(12'(12'h114 + core * 12'h40), 32'h0001_0000);
      apb_write(12'(12'h118 + core * 12'h40), 32'h0000_0800);
      apb_write(12'(12'h11C + core * 12'h40), 32'h8000_0000);
      apb_write(12'(12'h120 + core * 12'h40), 32'h0000_0001);
      apb_write(12'(12'h124 + core * 12'h40), 32'h0002_0000);
      apb_write(12'(12'h128 + core * 12'h40), 32'h3);
    end

    // Partial strobes and unprivileged accesses to every mapped register
    for (addr = 0; addr < 12'h100 + NUM_CORES * 12'h40; addr += 4) begin
      if (model_mapped(12'(addr))) begin
        apb_transfer(1'b1, 12'(addr), random_value(12'(addr)), 4'($urandom_range(14)), 3'b001,
                     rdata, error);
        apb_transfer(1'b1, 12'(addr), random_value(12'(addr)), 4'hF, 3'($urandom_range(3) * 2),
                     rdata, error);
        apb_transfer(1'b0, 12'(addr), 0, 4'h0, 3'($urandom_range(3) * 2), rdata, error);
      end
    end
    read_all();
  endtask

  reg [11:0] addr_ro[5] = '{12'h000, 12'h004, 12'h030, 12'h034, 12'h038};

  // Shadow registers take effect only at commit
  task automatic test_commit();
    integer core;
    integer step;
    reg [31:0] rdata;
    $display("shadow registers and commit");
    for (step = 0; step < 4 * NUM_CORES; step++) begin
      core = $urandom_range(NUM_CORES - 1);
      apb_write(12'(12'h100 + core * 12'h40), 32'($urandom_range(2)));
      apb_write(12'(12'h104 + core * 12'h40), 32'($urandom_range(16'hFFFF)));
      apb_write(12'(12'h108 + core * 12'h40), 32'($urandom_range(12'hFFF)));
      apb_write(12'(12'h10C + core * 12'h40), 32'($urandom_range(12'hFFF)));
      apb_write(12'(12'h110 + core * 12'h40), $urandom & 32'hFFFF_F000);
      apb_write(12'(12'h114 + core * 12'h40), 32'($urandom_range(16'hFFFF)));
      apb_write(12'(12'h118 + core * 12'h40), $urandom & 32'hFFFF_F000);
      apb_write(12'(12'h11C + core * 12'h40), 32'($urandom_range(16'hFFFF)));
      apb_write(12'(12'h120 + core * 12'h40), $urandom & 32'hFFFF_F000);
      apb_write(12'(12'h124 + core * 12'h40), 32'($urandom_range(16'hFFFF)));
      apb_read(12'(12'h114 + core * 12'h40), rdata);
      if ($urandom_range(3) != 0) apb_write(12'(12'h128 + core * 12'h40), 32'h1);
      else apb_write(12'(12'h128 + core * 12'h40), 32'h0);
      apb_write(12'(12'h100 + core * 12'h40), 32'($urandom_range(2)));
    end
    read_all();
  endtask

  // CANCEL_COUNT reads the count and any full write pulses its clear
  task automatic test_cancel_count();
    reg [31:0] rdata;
    bit error;
    reg [31:0] values[4] = '{32'h0000_0000, 32'hFFFF_FFFF, 32'h8000_0001, 32'h0000_002A};
    $display("CANCEL_COUNT");
    foreach (values[index]) begin
      @(negedge clk);
      ras_cancel_count = values[index];
      apb_read(12'h060, rdata);
      if (rdata !== values[index]) fail($sformatf("CANCEL_COUNT read %h", rdata));
      apb_write(12'h060, values[index]);
    end
    apb_write(12'h060, $urandom);
    apb_write(12'h060, 32'h0);
    apb_transfer(1'b1, 12'h060, 32'h1, 4'h7, 3'b001, rdata, error);
    if (!error) fail("partial CANCEL_COUNT write accepted");
    apb_transfer(1'b1, 12'h060, 32'h1, 4'hF, 3'b000, rdata, error);
    if (!error) fail("unprivileged CANCEL_COUNT write accepted");
    apb_write(12'h05C, 32'h0);
    apb_write(12'h060, 32'h0);
    apb_write(12'h064, 32'h0);
    apb_read(12'h064, rdata);
  endtask

  // Random legal and illegal traffic
  task automatic test_random(input integer count);
    integer step;
    reg [11:0] addr;
    reg [31:0] rdata;
    bit error;
    $display("random traffic, %0d transfers", count);
    for (step = 0; step < count; step++) begin
      if ($urandom_range(19) == 0) shuffle_ras();
      case ($urandom_range(
          9
      ))
        0: addr = 12'($urandom_range(4095));
        1, 2, 3: addr = 12'($urandom_range(24) * 4);
        default: addr = 12'(12'h100 + $urandom_range(NUM_CORES * 16 - 1) * 4);
      endcase
      if ($urandom_range(1) != 0) begin
        apb_transfer(1'b1, addr, random_value(addr), ($urandom_range(19
                     ) == 0) ? 4'($urandom) : 4'hF, ($urandom_range(19
                     ) == 0) ? 3'b000 : 3'($urandom) | 3'b001, rdata, error);
      end else begin
        apb_transfer(1'b0, addr, 0, 4'h0, ($urandom_range(19) == 0) ? 3'b010 : 3'b001, rdata,
                     error);
      end
    end
    read_all();
  endtask

  // Reset in mid-traffic, then a transfer in the first cycle after it
  task automatic test_mid_reset();
    reg [31:0] rdata;
    $display("reset in mid-traffic");
    fork
      begin
        test_random(20);
      end
      begin
        repeat (17) @(posedge clk);
        #0.3;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    psel = 1'b0;
    penable = 1'b0;
    model_reset();
    #0.2;
    if (pready !== 1'b0 || pslverr !== 1'b0 || ras_valid !== 1'b0) fail("outputs active in reset");
    repeat (3) @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high in reset");
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    apb_read(12'h00C, rdata);
    read_all();
  endtask

  initial begin
    reg [31:0] rdata;
    errors = 0;
    transfers = 0;
    error_transfers = 0;
    neg_count = 0;
    seed = 1;
    test_name = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    $display("tb_csr: test %s seed %0d cores %0d", test_name, seed, NUM_CORES);
    if (test_name != "all" && test_name != "directed" && test_name != "random")
      fail($sformatf("unknown test %s", test_name));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    exp_irq_clear = 0;
    exp_log_clear = 0;
    exp_count_clear = 0;
    exp_cancel_clear = 0;
    exp_ras_valid = 0;
    exp_ras_addr = 0;
    ras_irq_status = 8'h5A;
    ras_log_valid = 1'b1;
    ras_log_overflow = 1'b0;
    ras_log_class = 3'd6;
    ras_log_src = 3'd4;
    ras_log_core = 3'd2;
    ras_log_addr = 48'hABCD_1234_5678;
    ras_counts = {8{32'hFFFF_FFFF}};
    ras_cancel_count = 32'hFFFF_FFFF;
    model_reset();

    // Assert reset with an edge so the asynchronous reset acts at once
    #0.1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high in reset");
    #0.3;
    rst_n = 1'b1;

    // Read in the first cycle after reset
    apb_read(12'h000, rdata);

    if (test_name == "all" || test_name == "directed") begin
      test_reset_values();
      test_errors();
      test_commit();
      test_cancel_count();
      test_mid_reset();
    end
    if (test_name == "all" || test_name == "random") begin
      test_random(3000);
    end

    $display("tb_csr: %0d transfers, %0d with PSLVERR", transfers, error_transfers);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #2000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
