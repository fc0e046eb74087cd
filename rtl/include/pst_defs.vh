// Penstemon-TLB shared definitions
//
// Included inside every module body, so it carries no include guard.

// Each module uses only part of these definitions.
/* verilator lint_off UNUSEDPARAM */

// Address widths
localparam VA_W = 48;
localparam PA_W = 48;
localparam PAGE_SHIFT = 12;
localparam PN_W = 36;
localparam LVL_BITS = 9;

// Tag and context widths
localparam MODE_W = 2;
localparam VMID_W = 16;
localparam TAGID_W = 12;
localparam CORE_W = 3;
localparam TLB_ID_W = 4;
localparam LK_ID_W = 4;
localparam MQ_ID_W = 3;
localparam MSHR_ID_W = 3;
localparam WCTX_W = 3;
localparam SLICE_ID_W = 2;
localparam EPOCH_W = 3;

// Miss-queue entries per TLB and MSHR slots per slice, as the cancel vectors carry them
localparam MQ_ENTRIES = 1 << MQ_ID_W;
localparam MSHR_SLOTS = 1 << MSHR_ID_W;

// Lookup ports per core in a flush mask {data 1, data 0, fetch}
localparam FLUSH_PORTS_W = 3;

// Translation modes
localparam [MODE_W-1:0] MODE_HOST = 2'd0;
localparam [MODE_W-1:0] MODE_NESTED = 2'd1;
localparam [MODE_W-1:0] MODE_S2OFF = 2'd2;
localparam [MODE_W-1:0] MODE_RSVD = 2'd3;

// Access types
localparam ACC_W = 2;
localparam [ACC_W-1:0] ACC_FETCH = 2'd0;
localparam [ACC_W-1:0] ACC_LOAD = 2'd1;
localparam [ACC_W-1:0] ACC_STORE = 2'd2;

// Page sizes
localparam SIZE_W = 2;
localparam [SIZE_W-1:0] SIZE_4K = 2'd0;
localparam [SIZE_W-1:0] SIZE_2M = 2'd1;
localparam [SIZE_W-1:0] SIZE_1G = 2'd2;

// Memory types, ordered from most to least restrictive
localparam MT_W = 3;
localparam [MT_W-1:0] MT_DEVICE = 3'd0;
localparam [MT_W-1:0] MT_UC = 3'd1;
localparam [MT_W-1:0] MT_WC = 3'd2;
localparam [MT_W-1:0] MT_WT = 3'd3;
localparam [MT_W-1:0] MT_WB = 3'd4;

// Permission vector {user, execute, write, read}
localparam PERM_W = 4;
localparam PERM_R = 0;
localparam PERM_W_BIT = 1;
localparam PERM_X = 2;
localparam PERM_U = 3;

// Response status
localparam STATUS_W = 2;
localparam [STATUS_W-1:0] STATUS_OK = 2'd0;
localparam [STATUS_W-1:0] STATUS_FAULT = 2'd1;
localparam [STATUS_W-1:0] STATUS_ERROR = 2'd2;
// Answer of a cancelled request inside the block, never at a lookup port
localparam [STATUS_W-1:0] STATUS_CANCELLED = 2'd3;

// Fault and error causes
localparam CAUSE_W = 4;
localparam [CAUSE_W-1:0] CAUSE_NONE = 4'd0;
localparam [CAUSE_W-1:0] CAUSE_NOT_PRESENT = 4'd1;
localparam [CAUSE_W-1:0] CAUSE_RESERVED = 4'd2;
localparam [CAUSE_W-1:0] CAUSE_PERM_READ = 4'd3;
localparam [CAUSE_W-1:0] CAUSE_PERM_WRITE = 4'd4;
localparam [CAUSE_W-1:0] CAUSE_PERM_EXEC = 4'd5;
localparam [CAUSE_W-1:0] CAUSE_PERM_USER = 4'd6;
localparam [CAUSE_W-1:0] CAUSE_BUS_ERROR = 4'd8;
localparam [CAUSE_W-1:0] CAUSE_TIMEOUT = 4'd9;
localparam [CAUSE_W-1:0] CAUSE_RETRY = 4'd10;
localparam [CAUSE_W-1:0] CAUSE_NO_EXCL = 4'd11;

// Fault stage
localparam [0:0] STAGE_1 = 1'b0;
localparam [0:0] STAGE_2 = 1'b1;

// Guest x86-64 descriptor bits
localparam GD_P = 0;
localparam GD_RW = 1;
localparam GD_US = 2;
localparam GD_PWT = 3;
localparam GD_PCD = 4;
localparam GD_A = 5;
localparam GD_D = 6;
localparam GD_PS = 7;
localparam GD_G = 8;
localparam GD_PAT4K = 7;
localparam GD_PAT_LARGE = 12;
localparam GD_ADDR_LSB = 12;
localparam GD_ADDR_MSB = 47;
localparam GD_RSVD_LSB = 48;
localparam GD_RSVD_MSB = 51;
localparam GD_NX = 63;

// Host descriptor bits
localparam HD_VALID = 0;
localparam HD_TABLE = 1;
localparam HD_R = 2;
localparam HD_W = 3;
localparam HD_X = 4;
localparam HD_U = 5;
localparam HD_G = 6;
localparam HD_MT_LSB = 7;
localparam HD_MT_MSB = 9;
localparam HD_AF = 10;
localparam HD_RSVD11 = 11;
localparam HD_ADDR_LSB = 12;
localparam HD_ADDR_MSB = 47;
localparam HD_RSVD_LSB = 48;
localparam HD_RSVD_MSB = 63;

// Invalidation types
localparam INV_TYPE_W = 4;
localparam [INV_TYPE_W-1:0] INV_GUEST_VA = 4'd0;
localparam [INV_TYPE_W-1:0] INV_GUEST_PCID = 4'd1;
localparam [INV_TYPE_W-1:0] INV_GUEST_GLOBAL = 4'd2;
localparam [INV_TYPE_W-1:0] INV_GUEST_ALL = 4'd3;
localparam [INV_TYPE_W-1:0] INV_HOST_VA = 4'd4;
localparam [INV_TYPE_W-1:0] INV_HOST_ASID = 4'd5;
localparam [INV_TYPE_W-1:0] INV_S2_IPA = 4'd6;
localparam [INV_TYPE_W-1:0] INV_S2_VMID = 4'd7;

// Invalidation descriptor {vmid, tagid, page, type}
localparam INVD_TYPE_LSB = 0;
localparam INVD_PAGE_LSB = INVD_TYPE_LSB + INV_TYPE_W;
localparam INVD_TAGID_LSB = INVD_PAGE_LSB + PN_W;
localparam INVD_VMID_LSB = INVD_TAGID_LSB + TAGID_W;
localparam INVD_W = INVD_VMID_LSB + VMID_W;

// Lookup context {s2root, s1root, tagid, vmid, mode}
localparam CTX_MODE_LSB = 0;
localparam CTX_VMID_LSB = CTX_MODE_LSB + MODE_W;
localparam CTX_TAGID_LSB = CTX_VMID_LSB + VMID_W;
localparam CTX_S1ROOT_LSB = CTX_TAGID_LSB + TAGID_W;
localparam CTX_S2ROOT_LSB = CTX_S1ROOT_LSB + PN_W;
localparam CTX_W = CTX_S2ROOT_LSB + PN_W;

// Miss request, L1 to crossbar {mark, ctx, core, user, acc, vpn, mqid}
localparam MREQ_MQID_LSB = 0;
localparam MREQ_VPN_LSB = MREQ_MQID_LSB + MQ_ID_W;
localparam MREQ_ACC_LSB = MREQ_VPN_LSB + PN_W;
localparam MREQ_USER_LSB = MREQ_ACC_LSB + ACC_W;
localparam MREQ_CORE_LSB = MREQ_USER_LSB + 1;
localparam MREQ_CTX_LSB = MREQ_CORE_LSB + CORE_W;
localparam MREQ_MARK_LSB = MREQ_CTX_LSB + CTX_W;
localparam MREQ_W = MREQ_MARK_LSB + 1;

// Slice request, crossbar to slice {src TLB, miss request}
localparam SREQ_MREQ_LSB = 0;
localparam SREQ_SRC_LSB = MREQ_W;
localparam SREQ_W = SREQ_SRC_LSB + TLB_ID_W;

// Walk request, slice to walker {miss request with MSHR id in the mqid field}
localparam WREQ_W = MREQ_W;

// Response record for fills and walk results, with the answer-only flag on top
localparam RREC_STATUS_LSB = 0;
localparam RREC_SIZE_LSB = RREC_STATUS_LSB + STATUS_W;
localparam RREC_GSIZE_LSB = RREC_SIZE_LSB + SIZE_W;
localparam RREC_GLOBAL_LSB = RREC_GSIZE_LSB + SIZE_W;
localparam RREC_PPN_LSB = RREC_GLOBAL_LSB + 1;
localparam RREC_PERM_LSB = RREC_PPN_LSB + PN_W;
localparam RREC_MT_LSB = RREC_PERM_LSB + PERM_W;
localparam RREC_DIRTY_LSB = RREC_MT_LSB + MT_W;
localparam RREC_FSTAGE_LSB = RREC_DIRTY_LSB + 1;
localparam RREC_FLEVEL_LSB = RREC_FSTAGE_LSB + 1;
localparam RREC_FCAUSE_LSB = RREC_FLEVEL_LSB + 2;
localparam RREC_FTABLE_LSB = RREC_FCAUSE_LSB + CAUSE_W;
localparam RREC_FIPA_LSB = RREC_FTABLE_LSB + 1;
localparam RREC_EPOCH_LSB = RREC_FIPA_LSB + PA_W;
localparam RREC_AO_LSB = RREC_EPOCH_LSB + EPOCH_W;
localparam RREC_W = RREC_AO_LSB + 1;

// RAS event {addr, core, class}
localparam RAS_CLASS_W = 3;
localparam [RAS_CLASS_W-1:0] RAS_L1_PARITY = 3'd0;
localparam [RAS_CLASS_W-1:0] RAS_L2_PARITY = 3'd1;
localparam [RAS_CLASS_W-1:0] RAS_PWC_PARITY = 3'd2;
localparam [RAS_CLASS_W-1:0] RAS_POISON = 3'd3;
localparam [RAS_CLASS_W-1:0] RAS_TIMEOUT = 3'd4;
localparam [RAS_CLASS_W-1:0] RAS_UPDATE = 3'd5;
localparam [RAS_CLASS_W-1:0] RAS_APB = 3'd6;
localparam [RAS_CLASS_W-1:0] RAS_INV_TYPE = 3'd7;
localparam RAS_NUM_CLASSES = 8;
localparam RASE_CLASS_LSB = 0;
localparam RASE_CORE_LSB = RASE_CLASS_LSB + RAS_CLASS_W;
localparam RASE_ADDR_LSB = RASE_CORE_LSB + CORE_W;
localparam RASE_W = RASE_ADDR_LSB + PA_W;

// Errors found in one cycle by one parity source
localparam RAS_NUM_W = 8;

// RAS error sources
localparam RAS_SRC_W = 3;
localparam [RAS_SRC_W-1:0] RAS_SRC_L1 = 3'd0;
localparam [RAS_SRC_W-1:0] RAS_SRC_L2 = 3'd1;
localparam [RAS_SRC_W-1:0] RAS_SRC_PWC = 3'd2;
localparam [RAS_SRC_W-1:0] RAS_SRC_WALK = 3'd3;
localparam [RAS_SRC_W-1:0] RAS_SRC_CSR = 3'd4;
localparam [RAS_SRC_W-1:0] RAS_SRC_SDN = 3'd5;

// Walk-cache lookup latency, request cycle to response cycle
localparam PWC_LAT = 3;

// S1WC lookup response {s2perm, nx, user, write, s2blk, sig, table ipa, table pa, level, hit}
localparam SIG_W = 32;
localparam S1R_HIT_LSB = 0;
localparam S1R_LEVEL_LSB = S1R_HIT_LSB + 1;
localparam S1R_PA_LSB = S1R_LEVEL_LSB + 2;
localparam S1R_IPA_LSB = S1R_PA_LSB + PN_W;
localparam S1R_SIG_LSB = S1R_IPA_LSB + PN_W;
localparam S1R_S2BLK_LSB = S1R_SIG_LSB + SIG_W;
localparam S1R_W_LSB = S1R_S2BLK_LSB + 1;
localparam S1R_U_LSB = S1R_W_LSB + 1;
localparam S1R_NX_LSB = S1R_U_LSB + 1;
localparam S1R_S2PERM_LSB = S1R_NX_LSB + 1;
localparam S1R_W_TOTAL = S1R_S2PERM_LSB + 3;

// S1WC fill {s1 response fields without hit, key}
localparam S1F_MODE_LSB = 0;
localparam S1F_VMID_LSB = S1F_MODE_LSB + MODE_W;
localparam S1F_TAGID_LSB = S1F_VMID_LSB + VMID_W;
localparam S1F_ROOT_LSB = S1F_TAGID_LSB + TAGID_W;
localparam S1F_VPN_LSB = S1F_ROOT_LSB + PN_W;
localparam S1F_DATA_LSB = S1F_VPN_LSB + PN_W;
localparam S1F_W = S1F_DATA_LSB + S1R_W_TOTAL;

// Stage-2 lookup response {s2wc pa, s2wc level, s2wc hit, ntlb memtype, ntlb perm, ntlb size, ntlb ppn, ntlb hit}
localparam S2R_NHIT_LSB = 0;
localparam S2R_NPPN_LSB = S2R_NHIT_LSB + 1;
localparam S2R_NSIZE_LSB = S2R_NPPN_LSB + PN_W;
localparam S2R_NPERM_LSB = S2R_NSIZE_LSB + SIZE_W;
localparam S2R_NMT_LSB = S2R_NPERM_LSB + 3;
localparam S2R_WHIT_LSB = S2R_NMT_LSB + MT_W;
localparam S2R_WLEVEL_LSB = S2R_WHIT_LSB + 1;
localparam S2R_WPA_LSB = S2R_WLEVEL_LSB + 2;
localparam S2R_W_TOTAL = S2R_WPA_LSB + PN_W;

// NTLB fill {memtype, perm, size, ppn, ipa page, vmid}
localparam NTF_VMID_LSB = 0;
localparam NTF_IPA_LSB = NTF_VMID_LSB + VMID_W;
localparam NTF_PPN_LSB = NTF_IPA_LSB + PN_W;
localparam NTF_SIZE_LSB = NTF_PPN_LSB + PN_W;
localparam NTF_PERM_LSB = NTF_SIZE_LSB + SIZE_W;
localparam NTF_MT_LSB = NTF_PERM_LSB + 3;
localparam NTF_W = NTF_MT_LSB + MT_W;

// S2WC fill {table pa, level, ipa page, vmid}
localparam S2F_VMID_LSB = 0;
localparam S2F_IPA_LSB = S2F_VMID_LSB + VMID_W;
localparam S2F_LEVEL_LSB = S2F_IPA_LSB + PN_W;
localparam S2F_PA_LSB = S2F_LEVEL_LSB + 2;
localparam S2F_W = S2F_PA_LSB + PN_W;

// Update engine status to the walker
localparam AD_ST_W = 3;
localparam [AD_ST_W-1:0] AD_ST_DONE = 3'd0;
localparam [AD_ST_W-1:0] AD_ST_CHANGED = 3'd1;
localparam [AD_ST_W-1:0] AD_ST_RETRY = 3'd2;
localparam [AD_ST_W-1:0] AD_ST_NO_EXCL = 3'd3;
localparam [AD_ST_W-1:0] AD_ST_POISON = 3'd4;
localparam [AD_ST_W-1:0] AD_ST_ABORTED = 3'd5;

// AXI responses
localparam [1:0] AXI_OKAY = 2'b00;
localparam [1:0] AXI_EXOKAY = 2'b01;
localparam [1:0] AXI_SLVERR = 2'b10;
localparam [1:0] AXI_DECERR = 2'b11;
localparam AXI_ID_W = 4;
localparam AXI_DATA_W = 128;

// S1WC lookup key, the low fields of an S1WC fill
localparam S1K_W = S1F_DATA_LSB;

// Register-fed configuration widths
localparam CSR_TIMEOUT_W = 20;
localparam CSR_RETRY_W = 8;
localparam CSR_SCRUB_W = 16;
localparam RAS_CNT_W = 32;

// Queue depths shared across unit boundaries
localparam SLICE_INQ_DEPTH = 4;
localparam XBAR_RET_CREDITS = 4;
localparam L1_SLOTS = 8;
localparam DESC_W = 64;

/* verilator lint_on UNUSEDPARAM */
