// Penstemon-TLB register map
//
// Included inside a module body after pst_defs.vh. Offsets are APB byte
// addresses; every register is 32 bits wide.

// Each module uses only part of these definitions.
/* verilator lint_off UNUSEDPARAM */

// Global registers
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_CONFIG = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_WALK_TIMEOUT = 12'h00C;
localparam [11:0] REG_RETRY_LIMIT = 12'h010;
localparam [11:0] REG_SCRUB_INTERVAL = 12'h014;
localparam [11:0] REG_IRQ_STATUS = 12'h020;
localparam [11:0] REG_IRQ_ENABLE = 12'h024;
localparam [11:0] REG_ERRLOG_INFO = 12'h030;
localparam [11:0] REG_ERRLOG_ADDR_LO = 12'h034;
localparam [11:0] REG_ERRLOG_ADDR_HI = 12'h038;
localparam [11:0] REG_ERRLOG_CLEAR = 12'h03C;
localparam [11:0] REG_COUNT_BASE = 12'h040;
localparam [11:0] REG_CANCEL_COUNT = 12'h060;

// Per-core context blocks at REG_CORE_BASE + core * REG_CORE_STRIDE
localparam [11:0] REG_CORE_BASE = 12'h100;
localparam [11:0] REG_CORE_STRIDE = 12'h040;
localparam [5:0] CORE_MODE = 6'h00;
localparam [5:0] CORE_VMID = 6'h04;
localparam [5:0] CORE_PCID = 6'h08;
localparam [5:0] CORE_ASID = 6'h0C;
localparam [5:0] CORE_GROOT_LO = 6'h10;
localparam [5:0] CORE_GROOT_HI = 6'h14;
localparam [5:0] CORE_HROOT_LO = 6'h18;
localparam [5:0] CORE_HROOT_HI = 6'h1C;
localparam [5:0] CORE_S2ROOT_LO = 6'h20;
localparam [5:0] CORE_S2ROOT_HI = 6'h24;
localparam [5:0] CORE_COMMIT = 6'h28;

// Identification
localparam [31:0] PST_ID_VALUE = 32'h5053_5401;

// CTRL fields
localparam CTRL_SCRUB_EN = 0;

// ERRLOG_INFO fields
localparam ERRLOG_VALID = 0;
localparam ERRLOG_OVERFLOW = 1;
localparam ERRLOG_CLASS_LSB = 4;
localparam ERRLOG_SRC_LSB = 8;
localparam ERRLOG_CORE_LSB = 12;

// CONFIG fields
localparam CONFIG_CORES_LSB = 0;
localparam CONFIG_SLICES_LSB = 8;
localparam CONFIG_WALKERS_LSB = 16;

// Reset values
localparam [CSR_TIMEOUT_W-1:0] RESET_WALK_TIMEOUT = 20'd65536;
localparam [CSR_RETRY_W-1:0] RESET_RETRY_LIMIT = 8'd16;
localparam [CSR_SCRUB_W-1:0] RESET_SCRUB_INTERVAL = 16'd1024;

/* verilator lint_on UNUSEDPARAM */
