// L2 TLB slice

module pst_l2slice (
    clk,
    rst_n,
    slice_id,
    sreq_valid,
    sreq,
    sreq_credit,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_dest,
    ret_mqid,
    ret_rec,
    ret_credit,
    wreq_valid,
    wreq_ready,
    wreq,
    wrsp_valid,
    wrsp_mshr,
    wrsp_rec,
    sdn_bc_valid,
    sdn_bc_desc,
    sdn_bc_epoch,
    sdn_bc_first,
    sdn_bc_last,
    sdn_bc_single,
    inv_ack,
    old_fill,
    csr_scrub_en,
    csr_scrub_interval,
    ras_valid,
    ras_event,
    ras_count,
    l1_orphan,
    wcancel
);

  parameter NUM_CORES = 8;
  parameter NUM_SETS = 128;
  parameter WAYS_4K = 6;
  parameter NUM_MSHRS = 8;
  parameter NUM_WAITERS = 16;
  parameter NUM_REPLAYS = 4;
  parameter NUM_FILTERS = 4;

  `include "pst_defs.vh"

  localparam NUM_WAYS = WAYS_4K + 2;

  // A batch holds at most one descriptor per core
  localparam PROBE_DEPTH = (NUM_CORES > 2) ? NUM_CORES : 2;
  localparam WAY_2M = WAYS_4K;
  localparam WAY_1G = WAYS_4K + 1;
  localparam SET_W = $clog2(NUM_SETS);
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam INQ_W = $clog2(SLICE_INQ_DEPTH);
  localparam INQ_CNT_W = $clog2(SLICE_INQ_DEPTH + 1);
  localparam CRED_W = $clog2(XBAR_RET_CREDITS + 1);
  localparam WT_CNT_W = $clog2(NUM_WAITERS + 1);
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);
  localparam ORPHAN_W = 2 * NUM_CORES * MQ_ENTRIES;
  localparam NUM_IDS = 1 << (TLB_ID_W + MQ_ID_W);

  // Entry word fields
  localparam ENT_MODE_LSB = 0;
  localparam ENT_VMID_LSB = ENT_MODE_LSB + MODE_W;
  localparam ENT_TAGID_LSB = ENT_VMID_LSB + VMID_W;
  localparam ENT_ROOT_LSB = ENT_TAGID_LSB + TAGID_W;
  localparam ENT_GLOBAL_LSB = ENT_ROOT_LSB + PN_W;
  localparam ENT_VPN_LSB = ENT_GLOBAL_LSB + 1;
  localparam ENT_PPN_LSB = ENT_VPN_LSB + PN_W;
  localparam ENT_PERM_LSB = ENT_PPN_LSB + PN_W;
  localparam ENT_MT_LSB = ENT_PERM_LSB + PERM_W;
  localparam ENT_DIRTY_LSB = ENT_MT_LSB + MT_W;
  localparam ENT_GSIZE_LSB = ENT_DIRTY_LSB + 1;
  localparam ENT_PAR_LSB = ENT_GSIZE_LSB + SIZE_W;
  localparam ENT_W = ENT_PAR_LSB + 1;

  input clk;
  input rst_n;
  input [SLICE_ID_W-1:0] slice_id;

  input sreq_valid;
  input [SREQ_W-1:0] sreq;
  output sreq_credit;

  output ret_pre_valid;
  output [TLB_ID_W-1:0] ret_pre_dest;
  output [MQ_ID_W-1:0] ret_pre_mqid;
  output ret_valid;
  output [TLB_ID_W-1:0] ret_dest;
  output [MQ_ID_W-1:0] ret_mqid;
  output [RREC_W-1:0] ret_rec;
  input ret_credit;

  output wreq_valid;
  input wreq_ready;
  output [WREQ_W-1:0] wreq;
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input [RREC_W-1:0] wrsp_rec;

  input sdn_bc_valid;
  input [INVD_W-1:0] sdn_bc_desc;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  input sdn_bc_first;
  input sdn_bc_last;
  input sdn_bc_single;
  output inv_ack;
  output old_fill;

  input csr_scrub_en;
  input [CSR_SCRUB_W-1:0] csr_scrub_interval;

  output ras_valid;
  output [RASE_W-1:0] ras_event;
  output [RAS_NUM_W-1:0] ras_count;

  input [ORPHAN_W-1:0] l1_orphan;
  output [MSHR_SLOTS-1:0] wcancel;

  // Size of a way
  function automatic [SIZE_W-1:0] way_size;
    input [WAY_W-1:0] way;
    begin
      if (way == WAY_1G[WAY_W-1:0]) way_size = SIZE_1G;
      else if (way == WAY_2M[WAY_W-1:0]) way_size = SIZE_2M;
      else way_size = SIZE_4K;
    end
  endfunction

  // Set index of a 4 KiB page number in a way
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SET_W-1:0] way_index;
    input integer way;
    input [PN_W-1:0] vpn;
    begin
      if (way == WAY_1G) way_index = vpn[18+:SET_W];
      else if (way == WAY_2M) way_index = vpn[9+:SET_W];
      else way_index = vpn[0+:SET_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;

  // Array state
  reg [NUM_SETS-1:0] l2_valid_a_q[0:NUM_WAYS-1];
  reg [NUM_SETS-1:0] l2_valid_b_q[0:NUM_WAYS-1];
  reg [6:0] l2_plru_q[0:NUM_SETS-1];

  // Input queue
  reg [SREQ_W-1:0] l2_inq_q[0:SLICE_INQ_DEPTH-1];
  reg [INQ_W-1:0] l2_inq_head_q;
  reg [INQ_W-1:0] l2_inq_tail_q;
  reg [INQ_CNT_W-1:0] l2_inq_count_q;
  reg [SLICE_INQ_DEPTH-1:0] l2_inq_mark_q;
  reg l2_sreq_credit_q;

  // Pipeline registers
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_LOOKUP = 2'd0;
  localparam [KIND_W-1:0] KIND_PROBE = 2'd1;
  localparam [KIND_W-1:0] KIND_SWEEP = 2'd2;

  reg l2_read_s1;
  reg l2_dead_s1;
  reg [KIND_W-1:0] l2_kind_s1;
  reg l2_replay_s1;
  reg [SREQ_W-1:0] l2_req_s1;
  reg [PN_W-1:0] l2_vpn_s1;
  reg [INVD_W-1:0] l2_desc_s1;
  reg [EPOCH_W-1:0] l2_epoch_s1;
  reg [NUM_FILTERS-1:0] l2_mask_s1;
  reg [SET_W-1:0] l2_addr_s1[0:NUM_WAYS-1];

  reg l2_read_s2;
  reg l2_dead_q_s2;
  reg [KIND_W-1:0] l2_kind_s2;
  reg l2_replay_s2;
  reg [SREQ_W-1:0] l2_req_s2;
  reg [EPOCH_W-1:0] l2_epoch_s2;
  reg [NUM_FILTERS-1:0] l2_mask_s2;
  reg [SET_W-1:0] l2_addr_s2[0:NUM_WAYS-1];
  reg [NUM_WAYS-1:0] l2_vsamp_s2;
  reg [ENT_W-1:0] l2_data_s2[0:NUM_WAYS-1];

  reg l2_lk_s3;
  reg l2_hit_s3;
  reg l2_dead_s3;
  reg l2_replay_s3;
  reg [SREQ_W-1:0] l2_req_s3;
  reg l2_ret_s3;
  reg [TLB_ID_W-1:0] l2_ret_dest_s3;
  reg [MQ_ID_W-1:0] l2_ret_mqid_s3;
  reg [RREC_W-1:0] l2_ret_rec_s3;
  reg l2_ras_s3;
  reg [RASE_W-1:0] l2_ras_event_s3;
  reg [RAS_NUM_W-1:0] l2_ras_count_s3;

  reg [CRED_W-1:0] l2_ret_cred_q;

  // Shootdown agent
  wire inv_probe_valid;
  wire [INVD_W-1:0] inv_probe_desc;
  wire [NUM_FILTERS-1:0] inv_filter_active;
  wire [NUM_FILTERS*INVD_W-1:0] inv_filter_desc;
  wire inv_flush_all;
  wire inv_sweep_pending;
  wire inv_sweep_reserve;
  wire [SET_W-1:0] inv_sweep_set;
  wire [NUM_FILTERS-1:0] inv_sweep_mask;
  wire [EPOCH_W-1:0] inv_cur_epoch;
  wire [EPOCH_W-1:0] inv_eff_epoch;
  wire inv_last_single;
  wire [INVD_W-1:0] inv_last_desc;

  // Miss handling, whose stage-2 root is not part of the L2 tag
  wire ms_fill_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_W-1:0] ms_fill_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PN_W-1:0] ms_fill_vpn;
  wire [RREC_W-1:0] ms_fill_rec;
  wire ms_fwd_valid;
  wire [TLB_ID_W-1:0] ms_fwd_dest;
  wire [MQ_ID_W-1:0] ms_fwd_mqid;
  wire [RREC_W-1:0] ms_fwd_rec;
  wire ms_replay_valid;
  wire [SREQ_W-1:0] ms_replay_req;
  wire [WT_CNT_W-1:0] ms_free_waiters;
  wire [RP_CNT_W-1:0] ms_free_replays;
  wire ms_park_wait;
  wire ms_old_fill;
  wire ms_replay_dead;
  wire [NUM_MSHRS-1:0] ms_wcancel;

  // Register the orphan bits on arrival
  reg [ORPHAN_W-1:0] l2_orphan_q;
  reg [NUM_IDS-1:0] l2_orphan_all;

  always @(posedge clk or negedge rst_n) begin : b_orphan
    if (!rst_n) l2_orphan_q <= {ORPHAN_W{1'b0}};
    else l2_orphan_q <= l1_orphan;
  end

  always @* begin : b_orphan_all
    l2_orphan_all = {NUM_IDS{1'b0}};
    l2_orphan_all[ORPHAN_W-1:0] = l2_orphan_q;
  end

  // Orphan bit of a request's source and miss-queue ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_orphan;
    input [NUM_IDS-1:0] bits;
    input [SREQ_W-1:0] req;
    begin
      req_orphan = bits[{req[SREQ_SRC_LSB+:TLB_ID_W], req[SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W]}];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Count lookups in flight for the resource checks. A lookup known to be
  // dead needs no waiter, because S2 answers it.
  wire l2_lk_s1 = l2_read_s1 && (l2_kind_s1 == KIND_LOOKUP);
  wire l2_lk_s2 = l2_read_s2 && (l2_kind_s2 == KIND_LOOKUP);
  wire l2_new_s1 = l2_lk_s1 && !l2_replay_s1;
  wire l2_new_s2 = l2_lk_s2 && !l2_replay_s2;
  wire l2_new_s3 = l2_lk_s3 && !l2_replay_s3;
  wire l2_live_s1 = l2_lk_s1 && !l2_dead_s1;
  wire l2_live_s2 = l2_lk_s2 && !l2_dead_q_s2;
  wire l2_live_s3 = l2_lk_s3 && !l2_dead_s3;

  wire [2:0] l2_lk_inflight = {2'd0, l2_live_s1} + {2'd0, l2_live_s2} + {2'd0, l2_live_s3};
  wire [2:0] l2_new_inflight = {2'd0, l2_new_s1} + {2'd0, l2_new_s2} + {2'd0, l2_new_s3};
  wire [CRED_W:0] l2_cred_avail = {1'b0, l2_ret_cred_q} - {{CRED_W{1'b0}}, l2_lk_s1}
      - {{CRED_W{1'b0}}, l2_lk_s2};

  // Keep one return credit for a waiting forward, so that lookups cannot
  // starve walk results
  wire l2_cred_ok = l2_cred_avail > {{CRED_W{1'b0}}, ms_fwd_valid};
  wire l2_waiter_ok = {1'b0, ms_free_waiters} > {{(WT_CNT_W - 2) {1'b0}}, l2_lk_inflight};
  wire l2_replay_ok = {1'b0, ms_free_replays} > {{(RP_CNT_W - 2) {1'b0}}, l2_new_inflight};

  // Keep one more waiter for the head of the park queue
  wire [WT_CNT_W:0] l2_new_need = {{(WT_CNT_W - 2) {1'b0}}, l2_lk_inflight} +
      {{WT_CNT_W{1'b0}}, ms_park_wait};
  wire l2_new_waiter_ok = {1'b0, ms_free_waiters} > l2_new_need;

  // A forward that lost the return port to a hit keeps lookups out of S0
  // for a cycle, so that hits cannot hold it off
  reg l2_fwd_denied_q;
  wire l2_lk_ok = l2_cred_ok && l2_waiter_ok && !l2_fwd_denied_q;

  // A dead head of the park queue replays without an MSHR or a waiter
  wire l2_dead_ok = ms_replay_dead && l2_cred_ok && !l2_fwd_denied_q;

  // Arbitrate S0
  wire l2_inq_valid = (l2_inq_count_q != {INQ_CNT_W{1'b0}});
  wire l2_sweep_rsv_s0 = inv_sweep_reserve;
  wire l2_probe_s0 = !l2_sweep_rsv_s0 && inv_probe_valid;
  wire l2_fill_slot_s0 = !l2_sweep_rsv_s0 && !inv_probe_valid && ms_fill_valid;

  // A fill keeps its S0 slot in a broadcast cycle but writes nothing and is
  // not granted, so that it waits. Arbitrating on sdn_bc_valid instead put
  // the input port in front of every way's address mux.
  wire l2_fill_s0 = l2_fill_slot_s0 && !sdn_bc_valid;
  wire l2_busy_s0 = l2_sweep_rsv_s0 || l2_probe_s0 || l2_fill_slot_s0;
  wire l2_replay_s0 = !l2_busy_s0 && ms_replay_valid && (l2_lk_ok || l2_dead_ok);
  wire l2_new_s0 = !l2_busy_s0 && !l2_replay_s0 && l2_inq_valid && l2_lk_ok && l2_replay_ok &&
      l2_new_waiter_ok;
  wire l2_sweep_s0 = l2_sweep_rsv_s0 || (!l2_busy_s0 && !l2_replay_s0 && !l2_new_s0 && inv_sweep_pending);
  wire l2_lookup_s0 = l2_replay_s0 || l2_new_s0;
  wire l2_read_s0 = l2_lookup_s0 || l2_probe_s0 || l2_sweep_s0;

  // Carry the mark and the crossed bits in the request's mark field. Every
  // stage ORs in the broadcast of the cycle in which it holds the request,
  // because the next holder takes it at the end of that cycle.
  localparam MARK_BIT = SREQ_MREQ_LSB + MREQ_MARK_LSB;
  localparam [SREQ_W-1:0] MARK_ONE = {{(SREQ_W - 1) {1'b0}}, 1'b1} << MARK_BIT;
  wire [SREQ_W-1:0] l2_bc_mark = sdn_bc_valid ? MARK_ONE : {SREQ_W{1'b0}};
  wire [SREQ_W-1:0] l2_inq_head_req = l2_inq_q[l2_inq_head_q] |
      (l2_inq_mark_q[l2_inq_head_q] ? MARK_ONE : {SREQ_W{1'b0}});
  wire [SREQ_W-1:0] l2_req_s0 = l2_replay_s0 ? ms_replay_req : l2_inq_head_req;
  wire [PN_W-1:0] l2_req_vpn_s0 = l2_req_s0[SREQ_MREQ_LSB+MREQ_VPN_LSB+:PN_W];
  wire [PN_W-1:0] l2_vpn_s0 = l2_probe_s0 ? inv_probe_desc[INVD_PAGE_LSB+:PN_W] : l2_req_vpn_s0;

  // Choose the fill's way
  wire [SIZE_W-1:0] l2_fill_size = ms_fill_rec[RREC_SIZE_LSB+:SIZE_W];
  wire [SET_W-1:0] l2_fill_set_4k = way_index(0, ms_fill_vpn);
  reg [WAY_W-1:0] l2_fill_way;
  reg [SET_W-1:0] l2_fill_set;
  reg l2_fill_inv_any;
  reg [WAY_W-1:0] l2_fill_inv_way;
  reg [WAY_W-1:0] l2_fill_lru_way;
  reg [6:0] l2_fill_tree;

  always @* begin : b_fill_way
    integer w;

    l2_fill_inv_any = 1'b0;
    l2_fill_inv_way = {WAY_W{1'b0}};
    for (w = WAYS_4K - 1; w >= 0; w = w - 1) begin
      if (!(l2_valid_a_q[w][l2_fill_set_4k] && l2_valid_b_q[w][l2_fill_set_4k])) begin
        l2_fill_inv_any = 1'b1;
        l2_fill_inv_way = w[WAY_W-1:0];
      end
    end

    // Walk the tree, steering away from leaves that do not exist
    l2_fill_tree = l2_plru_q[l2_fill_set_4k];
    l2_fill_lru_way = {WAY_W{1'b0}};
    if (WAYS_4K > 4 && l2_fill_tree[0]) begin
      if (WAYS_4K > 6 && l2_fill_tree[2])
        l2_fill_lru_way = (WAYS_4K > 7 && l2_fill_tree[6]) ? 3'd7 : 3'd6;
      else l2_fill_lru_way = (WAYS_4K > 5 && l2_fill_tree[5]) ? 3'd5 : 3'd4;
    end else begin
      if (WAYS_4K > 2 && l2_fill_tree[1])
        l2_fill_lru_way = (WAYS_4K > 3 && l2_fill_tree[4]) ? 3'd3 : 3'd2;
      else l2_fill_lru_way = (WAYS_4K > 1 && l2_fill_tree[3]) ? 3'd1 : 3'd0;
    end

    if (l2_fill_size == SIZE_1G) begin
      l2_fill_way = WAY_1G[WAY_W-1:0];
      l2_fill_set = way_index(WAY_1G, ms_fill_vpn);
    end else if (l2_fill_size == SIZE_2M) begin
      l2_fill_way = WAY_2M[WAY_W-1:0];
      l2_fill_set = way_index(WAY_2M, ms_fill_vpn);
    end else begin
      l2_fill_way = l2_fill_inv_any ? l2_fill_inv_way : l2_fill_lru_way;
      l2_fill_set = l2_fill_set_4k;
    end
  end

  // Build the fill's entry word
  reg [ PN_W-1:0] l2_fill_vpn_aligned;
  reg [ENT_W-1:0] l2_fill_entry;

  always @* begin : b_fill_entry
    l2_fill_vpn_aligned = ms_fill_vpn;
    if (l2_fill_size == SIZE_2M) l2_fill_vpn_aligned[8:0] = 9'd0;
    if (l2_fill_size == SIZE_1G) l2_fill_vpn_aligned[17:0] = 18'd0;
    l2_fill_entry = {ENT_W{1'b0}};
    l2_fill_entry[ENT_MODE_LSB+:MODE_W] = ms_fill_ctx[CTX_MODE_LSB+:MODE_W];
    l2_fill_entry[ENT_VMID_LSB+:VMID_W] = ms_fill_ctx[CTX_VMID_LSB+:VMID_W];
    l2_fill_entry[ENT_TAGID_LSB+:TAGID_W] = ms_fill_ctx[CTX_TAGID_LSB+:TAGID_W];
    l2_fill_entry[ENT_ROOT_LSB+:PN_W] = ms_fill_ctx[CTX_S1ROOT_LSB+:PN_W];
    l2_fill_entry[ENT_GLOBAL_LSB] = ms_fill_rec[RREC_GLOBAL_LSB];
    l2_fill_entry[ENT_VPN_LSB+:PN_W] = l2_fill_vpn_aligned;
    l2_fill_entry[ENT_PPN_LSB+:PN_W] = ms_fill_rec[RREC_PPN_LSB+:PN_W];
    l2_fill_entry[ENT_PERM_LSB+:PERM_W] = ms_fill_rec[RREC_PERM_LSB+:PERM_W];
    l2_fill_entry[ENT_MT_LSB+:MT_W] = ms_fill_rec[RREC_MT_LSB+:MT_W];
    l2_fill_entry[ENT_DIRTY_LSB] = ms_fill_rec[RREC_DIRTY_LSB];
    l2_fill_entry[ENT_GSIZE_LSB+:SIZE_W] = ms_fill_rec[RREC_GSIZE_LSB+:SIZE_W];
    l2_fill_entry[ENT_PAR_LSB] = ^l2_fill_entry[ENT_PAR_LSB-1:0];
  end

  // Address every way
  reg [SET_W-1:0] l2_addr_s0[0:NUM_WAYS-1];
  reg [NUM_WAYS-1:0] l2_ce_s0;

  always @* begin : b_s0_addr
    integer w;

    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      if (l2_fill_slot_s0) l2_addr_s0[w] = l2_fill_set;
      else if (l2_sweep_s0) l2_addr_s0[w] = inv_sweep_set;
      else l2_addr_s0[w] = way_index(w, l2_vpn_s0);
      l2_ce_s0[w] = l2_read_s0 || (l2_fill_s0 && l2_fill_way == w[WAY_W-1:0]);
    end
  end

  // Way RAMs
  wire [ENT_W-1:0] l2_rdata[0:NUM_WAYS-1];

  generate
    for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_way
      pst_sram_1p #(
          .DEPTH(NUM_SETS),
          .WIDTH(ENT_W)
      ) u_ram (
          .clk(clk),
          .ce(l2_ce_s0[g]),
          .we(l2_fill_s0),
          .addr(l2_addr_s0[g]),
          .wdata(l2_fill_entry),
          .rdata(l2_rdata[g])
      );
    end
  endgenerate

  // Input queue
  always @(posedge clk or negedge rst_n) begin : b_inq
    if (!rst_n) begin
      l2_inq_head_q <= {INQ_W{1'b0}};
      l2_inq_tail_q <= {INQ_W{1'b0}};
      l2_inq_count_q <= {INQ_CNT_W{1'b0}};
      l2_inq_mark_q <= {SLICE_INQ_DEPTH{1'b0}};
      l2_sreq_credit_q <= 1'b0;
    end else begin
      // Set the crossed bit of every slot, then load the arriving request's
      if (sdn_bc_valid) l2_inq_mark_q <= {SLICE_INQ_DEPTH{1'b1}};
      if (sreq_valid) l2_inq_mark_q[l2_inq_tail_q] <= sreq[MARK_BIT] || sdn_bc_valid;
      if (sreq_valid) l2_inq_tail_q <= l2_inq_tail_q + 1'b1;
      if (l2_new_s0) l2_inq_head_q <= l2_inq_head_q + 1'b1;
      l2_inq_count_q <= l2_inq_count_q + {{(INQ_CNT_W - 1) {1'b0}}, sreq_valid}
          - {{(INQ_CNT_W - 1) {1'b0}}, l2_new_s0};
      l2_sreq_credit_q <= l2_new_s0;
    end
  end

  always @(posedge clk) begin : b_inq_payload
    if (sreq_valid) l2_inq_q[l2_inq_tail_q] <= sreq;
  end

  // S0 to S1
  always @(posedge clk or negedge rst_n) begin : b_pipe_ctrl
    if (!rst_n) begin
      l2_read_s1   <= 1'b0;
      l2_read_s2   <= 1'b0;
      l2_dead_s1   <= 1'b0;
      l2_dead_q_s2 <= 1'b0;
    end else begin
      l2_read_s1   <= l2_read_s0;
      l2_read_s2   <= l2_read_s1;
      l2_dead_s1   <= l2_replay_s0 && ms_replay_dead;
      l2_dead_q_s2 <= l2_lk_s1 && (l2_dead_s1 || req_orphan(l2_orphan_all, l2_req_s1));
    end
  end

  always @(posedge clk) begin : b_pipe_payload
    integer w;

    if (l2_read_s0) begin
      l2_kind_s1 <= l2_lookup_s0 ? KIND_LOOKUP : l2_probe_s0 ? KIND_PROBE : KIND_SWEEP;
      l2_replay_s1 <= l2_replay_s0;
      l2_req_s1 <= l2_req_s0 | l2_bc_mark;
      l2_vpn_s1 <= l2_vpn_s0;
      l2_desc_s1 <= inv_probe_desc;
      l2_epoch_s1 <= inv_eff_epoch;
      l2_mask_s1 <= inv_sweep_mask;
      for (w = 0; w < NUM_WAYS; w = w + 1) l2_addr_s1[w] <= l2_addr_s0[w];
    end
    if (l2_read_s1) begin
      l2_kind_s2 <= l2_kind_s1;
      l2_replay_s2 <= l2_replay_s1;
      l2_req_s2 <= l2_req_s1 | l2_bc_mark;
      l2_epoch_s2 <= l2_epoch_s1;
      l2_mask_s2 <= l2_mask_s1;
      for (w = 0; w < NUM_WAYS; w = w + 1) begin
        l2_addr_s2[w]  <= l2_addr_s1[w];
        l2_data_s2[w]  <= l2_rdata[w];
        // Sample the valid pairs in S1. A fill written in this cycle sets its
        // pair only at the clock edge, so the sample matches the word read.
        l2_vsamp_s2[w] <= l2_valid_a_q[w][l2_addr_s1[w]] && l2_valid_b_q[w][l2_addr_s1[w]];
      end
    end
  end

  // S1 compare, parity, permission and coverage on the RAM output, so that
  // S2 only qualifies the results and picks the hit
  wire [MREQ_W-1:0] l2_mreq_s1 = l2_req_s1[SREQ_MREQ_LSB+:MREQ_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_W-1:0] l2_ctx_s1 = l2_mreq_s1[MREQ_CTX_LSB+:CTX_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_WAYS-1:0] l2_par_s1;
  wire [NUM_WAYS-1:0] l2_tag_s1;
  wire [NUM_WAYS-1:0] l2_perm_s1;
  wire [NUM_WAYS-1:0] l2_pcov_s1;
  wire [NUM_WAYS*NUM_FILTERS-1:0] l2_fcov_s1;

  generate
    for (g = 0; g < NUM_WAYS; g = g + 1) begin : g_check
      pst_l2_check #(
          .WAY_SIZE(g == WAY_1G ? 2 : (g == WAY_2M ? 1 : 0)),
          .NUM_FILTERS(NUM_FILTERS)
      ) u_check (
          .entry(l2_rdata[g]),
          .req_mode(l2_ctx_s1[CTX_MODE_LSB+:MODE_W]),
          .req_vmid(l2_ctx_s1[CTX_VMID_LSB+:VMID_W]),
          .req_tagid(l2_ctx_s1[CTX_TAGID_LSB+:TAGID_W]),
          .req_root(l2_ctx_s1[CTX_S1ROOT_LSB+:PN_W]),
          .req_vpn(l2_vpn_s1),
          .req_acc(l2_mreq_s1[MREQ_ACC_LSB+:ACC_W]),
          .req_user(l2_mreq_s1[MREQ_USER_LSB]),
          .probe_desc(l2_desc_s1),
          .filter_desc(inv_filter_desc),
          .parity_err(l2_par_s1[g]),
          .tag_hit(l2_tag_s1[g]),
          .perm_ok(l2_perm_s1[g]),
          .probe_cover(l2_pcov_s1[g]),
          .filter_cover(l2_fcov_s1[g*NUM_FILTERS+:NUM_FILTERS])
      );
    end
  endgenerate

  // S1 results and the filters they were checked against
  reg [NUM_WAYS-1:0] l2_par_q_s2;
  reg [NUM_WAYS-1:0] l2_tag_q_s2;
  reg [NUM_WAYS-1:0] l2_perm_q_s2;
  reg [NUM_WAYS-1:0] l2_pcov_q_s2;
  reg [NUM_WAYS*NUM_FILTERS-1:0] l2_fcov_q_s2;
  reg [NUM_FILTERS-1:0] l2_fseen_s2;

  // Mark the ways that a fill writes while the read is in S1
  reg [NUM_WAYS-1:0] l2_fwrite_s1;
  reg [NUM_WAYS-1:0] l2_fwrite_s2;

  always @* begin : b_fill_mark
    integer w;

    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      l2_fwrite_s1[w] = l2_fill_s0 && l2_fill_way == w[WAY_W-1:0] && l2_fill_set == l2_addr_s1[w];
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_fill_mark_reg
    if (!rst_n) l2_fwrite_s2 <= {NUM_WAYS{1'b0}};
    else if (l2_read_s1) l2_fwrite_s2 <= l2_fwrite_s1;
  end

  always @(posedge clk) begin : b_check_reg
    if (l2_read_s1) begin
      l2_par_q_s2  <= l2_par_s1;
      l2_tag_q_s2  <= l2_tag_s1;
      l2_perm_q_s2 <= l2_perm_s1;
      l2_pcov_q_s2 <= l2_pcov_s1;
      l2_fcov_q_s2 <= l2_fcov_s1;
      l2_fseen_s2  <= inv_filter_active;
    end
  end

  // S2 qualify with the valid pairs and the filters now active
  // Only the core and the miss-queue ID are read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  MREQ_W-1:0] l2_mreq_s2 = l2_req_s2[SREQ_MREQ_LSB+:MREQ_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_WAYS-1:0] l2_par_err_s2;
  wire [NUM_WAYS-1:0] l2_tag_hit_s2;
  wire [NUM_WAYS-1:0] l2_probe_cov_s2;
  reg  [NUM_WAYS-1:0] l2_filter_cov_s2;
  reg  [NUM_WAYS-1:0] l2_valid_s2;
  reg  [NUM_WAYS-1:0] l2_pair_err_s2;

  // The S2 registers hold their last read while no read is in S2. Qualify
  // every way with l2_read_s2, or a refetch into that set revives the old
  // result and clears and counts the new entry.
  always @* begin : b_s2_valid
    integer w;

    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      l2_valid_s2[w] = l2_read_s2 && l2_vsamp_s2[w] && l2_valid_a_q[w][l2_addr_s2[w]] &&
          l2_valid_b_q[w][l2_addr_s2[w]];
      l2_pair_err_s2[w] = l2_read_s2 &&
          (l2_valid_a_q[w][l2_addr_s2[w]] ^ l2_valid_b_q[w][l2_addr_s2[w]]);
      l2_filter_cov_s2[w] = l2_valid_s2[w] &&
          (|(l2_fcov_q_s2[w*NUM_FILTERS+:NUM_FILTERS] & l2_fseen_s2 & inv_filter_active));
    end
  end

  assign l2_par_err_s2   = l2_valid_s2 & l2_par_q_s2;
  assign l2_tag_hit_s2   = l2_valid_s2 & l2_tag_q_s2;
  assign l2_probe_cov_s2 = l2_valid_s2 & l2_pcov_q_s2;

  // A filter installed while the read was in S1 was not checked, so the
  // lookup misses
  wire l2_fnew_s2 = |(inv_filter_active & ~l2_fseen_s2);

  // Select the hit and check its permissions
  wire l2_lookup_s2 = l2_read_s2 && (l2_kind_s2 == KIND_LOOKUP);
  wire l2_probe_s2 = l2_read_s2 && (l2_kind_s2 == KIND_PROBE);
  wire l2_sweep_s2 = l2_read_s2 && (l2_kind_s2 == KIND_SWEEP);
  wire [NUM_WAYS-1:0] l2_match_s2 = l2_tag_hit_s2 & ~l2_par_err_s2 & ~l2_filter_cov_s2 &
      {NUM_WAYS{!l2_fnew_s2}};
  reg [WAY_W-1:0] l2_hit_way_s2;
  reg [ENT_W-1:0] l2_hit_ent_s2;
  reg l2_perm_ok_s2;
  wire [PERM_W-1:0] l2_hit_perm_s2 = l2_hit_ent_s2[ENT_PERM_LSB+:PERM_W];

  always @* begin : b_s2_select
    integer w;

    l2_hit_way_s2 = {WAY_W{1'b0}};
    l2_perm_ok_s2 = 1'b0;
    for (w = NUM_WAYS - 1; w >= 0; w = w - 1) begin
      if (l2_match_s2[w]) begin
        l2_hit_way_s2 = w[WAY_W-1:0];
        l2_perm_ok_s2 = l2_perm_q_s2[w];
      end
    end
    l2_hit_ent_s2 = l2_data_s2[l2_hit_way_s2];
  end

  // Answer a dead lookup at once, hit or miss. Its hit neither moves the
  // PLRU tree nor clears a way that fails the permission check, because no
  // walk follows it.
  wire l2_dead_s2 = l2_lookup_s2 && (l2_dead_q_s2 || req_orphan(l2_orphan_all, l2_req_s2));
  wire l2_hit_any_s2 = l2_lookup_s2 && (|l2_match_s2);
  wire l2_hit_s2 = l2_hit_any_s2 && l2_perm_ok_s2 && !l2_dead_s2;
  wire l2_perm_fail_s2 = l2_hit_any_s2 && !l2_perm_ok_s2 && !l2_dead_s2;
  wire l2_answer_s2 = l2_hit_s2 || l2_dead_s2;

  // Clear covered, failing and corrupt entries. A lookup also clears a tag
  // hit that a filter hid from it, because the walk that follows would
  // otherwise write the page into a second way before the sweep gets there.
  // For the same reason a failed permission check clears every matching
  // way, not only the one picked. Copies of a global page written for other
  // tag IDs all match, and the walk's entry would duplicate a higher one of
  // the lookup's own tag.
  // Skip a way that a fill wrote while the read was in S1, since the entry
  // that was checked is gone and the clear would remove the new one. A fill
  // in the S2 cycle itself is handled by the write order below.
  reg [NUM_WAYS-1:0] l2_clear_s2;
  wire [NUM_WAYS-1:0] l2_err_s2 = l2_par_err_s2 | l2_pair_err_s2;
  wire [NUM_WAYS-1:0] l2_hidden_s2 = l2_tag_hit_s2 & (l2_filter_cov_s2 | {NUM_WAYS{l2_fnew_s2}});

  always @* begin : b_s2_clear
    integer w;

    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      l2_clear_s2[w] = !l2_fwrite_s2[w] &&
          (l2_err_s2[w] || (l2_probe_s2 && l2_probe_cov_s2[w]) ||
           (l2_sweep_s2 && l2_filter_cov_s2[w]) ||
           (l2_perm_fail_s2 && l2_match_s2[w]) ||
           (l2_lookup_s2 && l2_hidden_s2[w]));
    end
  end

  // Build the hit record
  reg [RREC_W-1:0] l2_hit_rec_s2;

  always @* begin : b_s2_record
    l2_hit_rec_s2 = {RREC_W{1'b0}};
    l2_hit_rec_s2[RREC_STATUS_LSB+:STATUS_W] = STATUS_OK;
    l2_hit_rec_s2[RREC_SIZE_LSB+:SIZE_W] = way_size(l2_hit_way_s2);
    l2_hit_rec_s2[RREC_GSIZE_LSB+:SIZE_W] = l2_hit_ent_s2[ENT_GSIZE_LSB+:SIZE_W];
    l2_hit_rec_s2[RREC_GLOBAL_LSB] = l2_hit_ent_s2[ENT_GLOBAL_LSB];
    l2_hit_rec_s2[RREC_PPN_LSB+:PN_W] = l2_hit_ent_s2[ENT_PPN_LSB+:PN_W];
    l2_hit_rec_s2[RREC_PERM_LSB+:PERM_W] = l2_hit_perm_s2;
    l2_hit_rec_s2[RREC_MT_LSB+:MT_W] = l2_hit_ent_s2[ENT_MT_LSB+:MT_W];
    l2_hit_rec_s2[RREC_DIRTY_LSB] = l2_hit_ent_s2[ENT_DIRTY_LSB];
    l2_hit_rec_s2[RREC_EPOCH_LSB+:EPOCH_W] = l2_epoch_s2;
    if (l2_dead_s2) begin
      l2_hit_rec_s2 = {RREC_W{1'b0}};
      l2_hit_rec_s2[RREC_STATUS_LSB+:STATUS_W] = STATUS_CANCELLED;
    end
  end

  // First corrupt entry for the error log
  reg [WAY_W-1:0] l2_err_way_s2;

  always @* begin : b_s2_err_way
    integer w;

    l2_err_way_s2 = {WAY_W{1'b0}};
    for (w = NUM_WAYS - 1; w >= 0; w = w - 1) begin
      if (l2_err_s2[w]) l2_err_way_s2 = w[WAY_W-1:0];
    end
  end

  // Count the corrupt entries of the read
  reg [RAS_NUM_W-1:0] l2_err_count_s2;

  always @* begin : b_s2_err_count
    integer w;

    l2_err_count_s2 = {RAS_NUM_W{1'b0}};
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      l2_err_count_s2 = l2_err_count_s2 + {{(RAS_NUM_W - 1) {1'b0}}, l2_err_s2[w]};
    end
  end

  // Share the return port between hits and forwarded walk results
  wire l2_fwd_fire = ms_fwd_valid && !l2_answer_s2 && (l2_cred_avail != {(CRED_W + 1) {1'b0}});
  wire l2_ret_pre = l2_answer_s2 || l2_fwd_fire;

  // S2 to S3
  always @(posedge clk or negedge rst_n) begin : b_s3_ctrl
    if (!rst_n) begin
      l2_lk_s3 <= 1'b0;
      l2_dead_s3 <= 1'b0;
      l2_ret_s3 <= 1'b0;
      l2_ras_s3 <= 1'b0;
      l2_fwd_denied_q <= 1'b0;
      l2_ret_cred_q <= XBAR_RET_CREDITS[CRED_W-1:0];
    end else begin
      l2_lk_s3 <= l2_lookup_s2;
      l2_dead_s3 <= l2_dead_s2;
      l2_ret_s3 <= l2_ret_pre;
      l2_ras_s3 <= |l2_err_s2;
      l2_fwd_denied_q <= ms_fwd_valid && !l2_fwd_fire;
      l2_ret_cred_q <= l2_ret_cred_q - {{(CRED_W - 1) {1'b0}}, l2_ret_pre}
          + {{(CRED_W - 1) {1'b0}}, ret_credit};
    end
  end

  always @(posedge clk) begin : b_s3_payload
    l2_hit_s3 <= l2_answer_s2;
    l2_replay_s3 <= l2_replay_s2;
    l2_req_s3 <= l2_req_s2 | l2_bc_mark;
    if (l2_ret_pre) begin
      l2_ret_dest_s3 <= l2_answer_s2 ? l2_req_s2[SREQ_SRC_LSB+:TLB_ID_W] : ms_fwd_dest;
      l2_ret_mqid_s3 <= l2_answer_s2 ? l2_mreq_s2[MREQ_MQID_LSB+:MQ_ID_W] : ms_fwd_mqid;
      l2_ret_rec_s3  <= l2_answer_s2 ? l2_hit_rec_s2 : ms_fwd_rec;
    end
    l2_ras_event_s3 <= {RASE_W{1'b0}};
    l2_ras_event_s3[RASE_CLASS_LSB+:RAS_CLASS_W] <= RAS_L2_PARITY;
    l2_ras_event_s3[RASE_CORE_LSB+:CORE_W] <= l2_lookup_s2 ? l2_mreq_s2[MREQ_CORE_LSB+:CORE_W] :
        {CORE_W{1'b0}};
    l2_ras_event_s3[RASE_ADDR_LSB+:PA_W] <= {
      {(PA_W - 8 - WAY_W - SET_W) {1'b0}},
      {(8 - SLICE_ID_W) {1'b0}},
      slice_id,
      l2_err_way_s2,
      l2_addr_s2[l2_err_way_s2]
    };
    l2_ras_count_s3 <= l2_err_count_s2;
  end

  // Valid flops and replacement state
  wire [SET_W-1:0] l2_hit_set_s2 = l2_addr_s2[l2_hit_way_s2];

  always @(posedge clk or negedge rst_n) begin : b_valid_plru
    integer w;
    integer i;

    if (!rst_n) begin
      for (w = 0; w < NUM_WAYS; w = w + 1) begin
        l2_valid_a_q[w] <= {NUM_SETS{1'b0}};
        l2_valid_b_q[w] <= {NUM_SETS{1'b0}};
      end
      for (i = 0; i < NUM_SETS; i = i + 1) l2_plru_q[i] <= 7'd0;
    end else begin
      // Clear, then set on a fill, then flush. An S2 clear checked the entry
      // read two cycles before, so a fill into the same way now must win.
      for (w = 0; w < NUM_WAYS; w = w + 1) begin
        if (l2_clear_s2[w]) begin
          l2_valid_a_q[w][l2_addr_s2[w]] <= 1'b0;
          l2_valid_b_q[w][l2_addr_s2[w]] <= 1'b0;
        end
      end
      if (l2_fill_s0) begin
        l2_valid_a_q[l2_fill_way][l2_fill_set] <= 1'b1;
        l2_valid_b_q[l2_fill_way][l2_fill_set] <= 1'b1;
      end
      for (w = 0; w < NUM_WAYS; w = w + 1) begin
        if (inv_flush_all) begin
          l2_valid_a_q[w] <= {NUM_SETS{1'b0}};
          l2_valid_b_q[w] <= {NUM_SETS{1'b0}};
        end
      end

      // Point the tree away from the way just used
      if (l2_hit_s2 && l2_hit_way_s2 < WAYS_4K[WAY_W-1:0]) begin
        l2_plru_q[l2_hit_set_s2] <= plru_touch(l2_plru_q[l2_hit_set_s2], l2_hit_way_s2);
      end
      if (l2_fill_s0 && l2_fill_size == SIZE_4K) begin
        l2_plru_q[l2_fill_set] <= plru_touch(l2_plru_q[l2_fill_set], l2_fill_way);
      end
    end
  end

  // Tree bits after an access to a way
  function automatic [6:0] plru_touch;
    input [6:0] tree;
    input [WAY_W-1:0] way;
    reg [2:0] leaf;
    begin
      plru_touch = tree;
      leaf = {{(3 - WAY_W) {1'b0}}, way};
      plru_touch[0] = !leaf[2];
      if (leaf[2]) begin
        plru_touch[2] = !leaf[1];
        if (leaf[1]) plru_touch[6] = !leaf[0];
        else plru_touch[5] = !leaf[0];
      end else begin
        plru_touch[1] = !leaf[1];
        if (leaf[1]) plru_touch[4] = !leaf[0];
        else plru_touch[3] = !leaf[0];
      end
    end
  endfunction

  // Held translations older than the current epoch
  wire l2_old_pipe = (l2_lk_s1 && l2_epoch_s1 != inv_cur_epoch) ||
      (l2_lk_s2 && l2_epoch_s2 != inv_cur_epoch) ||
      (l2_ret_s3 && l2_ret_rec_s3[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK &&
       l2_ret_rec_s3[RREC_EPOCH_LSB+:EPOCH_W] != inv_cur_epoch);

  pst_l2_inv #(
      .NUM_SETS(NUM_SETS),
      .NUM_FILTERS(NUM_FILTERS),
      .PROBE_DEPTH(PROBE_DEPTH)
  ) u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_desc(sdn_bc_desc),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_first(sdn_bc_first),
      .sdn_bc_last(sdn_bc_last),
      .sdn_bc_single(sdn_bc_single),
      .probe_valid(inv_probe_valid),
      .probe_desc(inv_probe_desc),
      .probe_issue(l2_probe_s0),
      .probe_done(l2_probe_s2),
      .filter_active(inv_filter_active),
      .filter_desc(inv_filter_desc),
      .flush_all(inv_flush_all),
      .sweep_pending(inv_sweep_pending),
      .sweep_reserve(inv_sweep_reserve),
      .sweep_set(inv_sweep_set),
      .sweep_mask(inv_sweep_mask),
      .sweep_issue(l2_sweep_s0),
      .sweep_done(l2_sweep_s2),
      .sweep_done_mask(l2_mask_s2),
      .cur_epoch(inv_cur_epoch),
      .eff_epoch(inv_eff_epoch),
      .last_single(inv_last_single),
      .last_desc(inv_last_desc),
      .inv_ack(inv_ack),
      .csr_scrub_en(csr_scrub_en),
      .csr_scrub_interval(csr_scrub_interval)
  );

  pst_l2_mshr #(
      .NUM_MSHRS  (NUM_MSHRS),
      .NUM_WAITERS(NUM_WAITERS),
      .NUM_REPLAYS(NUM_REPLAYS),
      .NUM_CORES  (NUM_CORES)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .s3_valid(l2_lk_s3),
      .s3_miss(!l2_hit_s3),
      .s3_replay(l2_replay_s3),
      .s3_req(l2_req_s3 | l2_bc_mark),
      .wreq_valid(wreq_valid),
      .wreq_ready(wreq_ready),
      .wreq(wreq),
      .wrsp_valid(wrsp_valid),
      .wrsp_mshr(wrsp_mshr),
      .wrsp_rec(wrsp_rec),
      .slice_epoch(inv_cur_epoch),
      .batch_single(inv_last_single),
      .batch_desc(inv_last_desc),
      .fill_valid(ms_fill_valid),
      .fill_ctx(ms_fill_ctx),
      .fill_vpn(ms_fill_vpn),
      .fill_rec(ms_fill_rec),
      .fill_grant(l2_fill_s0),
      .bc_valid(sdn_bc_valid),
      .bc_desc(sdn_bc_desc),
      .fwd_valid(ms_fwd_valid),
      .fwd_dest(ms_fwd_dest),
      .fwd_mqid(ms_fwd_mqid),
      .fwd_rec(ms_fwd_rec),
      .fwd_grant(l2_fwd_fire),
      .replay_valid(ms_replay_valid),
      .replay_req(ms_replay_req),
      .replay_grant(l2_replay_s0),
      .free_waiters(ms_free_waiters),
      .free_replays(ms_free_replays),
      .park_wait(ms_park_wait),
      .old_fill(ms_old_fill),
      .orphan(l2_orphan_q),
      .replay_dead(ms_replay_dead),
      .wcancel(ms_wcancel)
  );

  // Outputs
  assign sreq_credit = l2_sreq_credit_q;
  assign ret_pre_valid = l2_ret_pre;
  assign ret_pre_dest = l2_answer_s2 ? l2_req_s2[SREQ_SRC_LSB+:TLB_ID_W] : ms_fwd_dest;
  assign ret_pre_mqid = l2_answer_s2 ? l2_mreq_s2[MREQ_MQID_LSB+:MQ_ID_W] : ms_fwd_mqid;
  assign ret_valid = l2_ret_s3;
  assign ret_dest = l2_ret_dest_s3;
  assign ret_mqid = l2_ret_mqid_s3;
  assign ret_rec = l2_ret_rec_s3;
  assign old_fill = ms_old_fill || l2_old_pipe;
  assign ras_valid = l2_ras_s3;
  assign ras_event = l2_ras_event_s3;
  assign ras_count = l2_ras_count_s3;

  generate
    if (NUM_MSHRS < MSHR_SLOTS) begin : g_wcancel_pad
      assign wcancel = {{(MSHR_SLOTS - NUM_MSHRS) {1'b0}}, ms_wcancel};
    end else begin : g_wcancel
      assign wcancel = ms_wcancel;
    end
  endgenerate

endmodule
