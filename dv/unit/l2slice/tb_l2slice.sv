// L2 slice testbench

module tb_l2slice;

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam NUM_TLBS = 16;
  localparam NUM_MQ = 8;
  localparam NUM_CTX = 6;
  localparam NUM_VPN = 48;
  localparam MAX_CYCLES = 200000;
  localparam REQ_TIMEOUT = 20000;

  // Slice sizes, with the bench as a one-slice build
  localparam NUM_SLICES = 1;
  localparam NUM_MSHRS = 8;
  localparam NUM_WAITERS = 16;
  localparam NUM_REPLAYS = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  reg sreq_valid;
  reg [SREQ_W-1:0] sreq;
  wire sreq_credit;
  wire ret_pre_valid;
  wire [TLB_ID_W-1:0] ret_pre_dest;
  wire [MQ_ID_W-1:0] ret_pre_mqid;
  wire ret_valid;
  wire [TLB_ID_W-1:0] ret_dest;
  wire [MQ_ID_W-1:0] ret_mqid;
  wire [RREC_W-1:0] ret_rec;
  reg ret_credit;
  wire wreq_valid;
  reg wreq_ready;
  wire [WREQ_W-1:0] wreq;
  reg wrsp_valid;
  reg [MSHR_ID_W-1:0] wrsp_mshr;
  reg [RREC_W-1:0] wrsp_rec;
  reg sdn_bc_valid;
  reg [INVD_W-1:0] sdn_bc_desc;
  reg [EPOCH_W-1:0] sdn_bc_epoch;
  reg sdn_bc_first;
  reg sdn_bc_last;
  reg sdn_bc_single;
  wire inv_ack;
  wire old_fill;
  reg csr_scrub_en;
  reg [CSR_SCRUB_W-1:0] csr_scrub_interval;
  wire ras_valid;
  wire [RASE_W-1:0] ras_event;
  wire [RAS_NUM_W-1:0] ras_count;
  reg [NUM_TLBS*MQ_ENTRIES-1:0] l1_orphan;
  wire [MSHR_SLOTS-1:0] wcancel;

  // Slice number seen in the error events
  localparam bit [SLICE_ID_W-1:0] TB_SLICE = 2;

  pst_l2slice #(
      .NUM_CORES  (8),
      .NUM_MSHRS  (NUM_MSHRS),
      .NUM_WAITERS(NUM_WAITERS),
      .NUM_REPLAYS(NUM_REPLAYS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slice_id(TB_SLICE),
      .sreq_valid(sreq_valid),
      .sreq(sreq),
      .sreq_credit(sreq_credit),
      .ret_pre_valid(ret_pre_valid),
      .ret_pre_dest(ret_pre_dest),
      .ret_pre_mqid(ret_pre_mqid),
      .ret_valid(ret_valid),
      .ret_dest(ret_dest),
      .ret_mqid(ret_mqid),
      .ret_rec(ret_rec),
      .ret_credit(ret_credit),
      .wreq_valid(wreq_valid),
      .wreq_ready(wreq_ready),
      .wreq(wreq),
      .wrsp_valid(wrsp_valid),
      .wrsp_mshr(wrsp_mshr),
      .wrsp_rec(wrsp_rec),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_desc(sdn_bc_desc),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_first(sdn_bc_first),
      .sdn_bc_last(sdn_bc_last),
      .sdn_bc_single(sdn_bc_single),
      .inv_ack(inv_ack),
      .old_fill(old_fill),
      .csr_scrub_en(csr_scrub_en),
      .csr_scrub_interval(csr_scrub_interval),
      .ras_valid(ras_valid),
      .ras_event(ras_event),
      .ras_count(ras_count),
      .l1_orphan(l1_orphan),
      .wcancel(wcancel)
  );

  // Reference page tables

  typedef struct packed {
    bit present;
    bit [1:0] size;
    bit [1:0] gsize;
    bit is_global;
    bit [35:0] ppn;
    bit [3:0] perm;
    bit [2:0] mt;
    bit dirty;
  } map_t;

  bit [1:0] ctx_mode[NUM_CTX];
  bit [15:0] ctx_vmid[NUM_CTX];
  bit [11:0] ctx_tagid[NUM_CTX];
  bit [35:0] ctx_root[NUM_CTX];
  bit [35:0] ctx_s2root[NUM_CTX];
  bit [35:0] ctx_s2root_prev[NUM_CTX];
  bit ctx_s2root_moved[NUM_CTX];
  bit [35:0] vpn_pool[NUM_VPN];

  bit [INVD_W-1:0] hist[$];
  bit dirty_set[longint unsigned];

  function automatic longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic bit [35:0] at_size(bit [35:0] vpn, bit [1:0] size);
    if (size == SIZE_1G) return {vpn[35:18], 18'd0};
    if (size == SIZE_2M) return {vpn[35:9], 9'd0};
    return vpn;
  endfunction

  // Shape of the guest page, independent of edits
  function automatic map_t map_shape(bit [1:0] mode, bit [15:0] vmid, bit [35:0] vpn);
    map_t m;
    longint unsigned h1 = mix64({46'd0, mode, vmid} ^ ({28'd0, vpn[35:18]} << 20) ^ 64'h1111);
    longint unsigned h2 = mix64({46'd0, mode, vmid} ^ ({28'd0, vpn[35:9]} << 20) ^ 64'h2222);
    longint unsigned h3;
    m = '0;
    if (h1 % 5 == 0) m.gsize = SIZE_1G;
    else if (h2 % 3 == 0) m.gsize = SIZE_2M;
    else m.gsize = SIZE_4K;
    m.size = m.gsize;
    // Splinter some nested pages onto smaller host pages
    h3 = mix64({46'd0, mode, vmid} ^ ({28'd0, at_size(vpn, m.gsize)} << 20) ^ 64'h3333);
    if (mode == MODE_NESTED && m.gsize != SIZE_4K && h3 % 2 == 0) m.size = m.gsize - 2'd1;
    m.is_global = (h3 % 7 == 3);
    return m;
  endfunction

  function automatic int gen_of(int c, bit glob, bit [35:0] vpn, bit [1:0] gsize);
    int n = 0;
    foreach (hist[i]) begin
      if (pst_inv_covers_tlb(hist[i], ctx_mode[c], ctx_vmid[c], ctx_tagid[c], glob, vpn, gsize))
        n++;
    end
    return n;
  endfunction

  function automatic longint unsigned page_key(int c, bit glob, bit [35:0] vpn, bit [1:0] gsize,
                                               int gen);
    longint unsigned k;
    k = {46'd0, ctx_mode[c], ctx_vmid[c]} ^ ({28'd0, at_size(vpn, gsize)} << 24);
    if (!glob) k = k ^ mix64({52'd0, ctx_tagid[c]} ^ ({28'd0, ctx_root[c]} << 12));
    return mix64(k ^ (64'(gen) << 56) ^ 64'h4444);
  endfunction

  function automatic map_t map_of(int c, bit [35:0] vpn);
    map_t m = map_shape(ctx_mode[c], ctx_vmid[c], vpn);
    int gen = gen_of(c, m.is_global, vpn, m.gsize);
    longint unsigned k = page_key(c, m.is_global, vpn, m.gsize, gen);
    longint unsigned hp = mix64(k ^ ({28'd0, at_size(vpn, m.size)}) ^ 64'h5555);
    m.present = (k % 11 != 0);
    m.ppn = at_size(hp[35:0], m.size);
    m.perm = {hp[40], hp[41], hp[42] | hp[43], 1'b1};
    m.mt = 3'(hp[46:44] % 5);
    m.dirty = hp[47] || dirty_set.exists(k);
    return m;
  endfunction

  function automatic bit perm_ok(bit [3:0] perm, bit dirty, bit [1:0] acc, bit user,
                                 bit need_dirty);
    bit ok;
    case (acc)
      ACC_FETCH: ok = perm[PERM_X];
      ACC_STORE: ok = perm[PERM_W_BIT] && (dirty || !need_dirty);
      default:   ok = perm[PERM_R];
    endcase
    if (user && !perm[PERM_U]) ok = 0;
    return ok;
  endfunction

  function automatic int find_ctx(bit [CTX_W-1:0] ctx);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx[CTX_MODE_LSB+:MODE_W] == ctx_mode[c] && ctx[CTX_VMID_LSB+:VMID_W] == ctx_vmid[c] &&
          ctx[CTX_TAGID_LSB+:TAGID_W] == ctx_tagid[c] && ctx[CTX_S1ROOT_LSB+:PN_W] == ctx_root[c])
        return c;
    end
    return -1;
  endfunction

  function automatic bit [CTX_W-1:0] ctx_word(int c);
    bit [CTX_W-1:0] x = '0;
    x[CTX_MODE_LSB+:MODE_W]   = ctx_mode[c];
    x[CTX_VMID_LSB+:VMID_W]   = ctx_vmid[c];
    x[CTX_TAGID_LSB+:TAGID_W] = ctx_tagid[c];
    x[CTX_S1ROOT_LSB+:PN_W]   = ctx_root[c];
    x[CTX_S2ROOT_LSB+:PN_W]   = ctx_s2root[c];
    return x;
  endfunction

  // Test state

  string test_name;
  int seed;
  int cycle = 0;
  int errors = 0;

  // Outstanding requests by TLB and miss-queue ID
  bit req_open[NUM_TLBS][NUM_MQ];
  int req_ctx[NUM_TLBS][NUM_MQ];
  bit [35:0] req_vpn[NUM_TLBS][NUM_MQ];
  bit [1:0] req_acc[NUM_TLBS][NUM_MQ];
  bit req_user[NUM_TLBS][NUM_MQ];
  int req_start[NUM_TLBS][NUM_MQ];
  int req_sent_at[NUM_TLBS][NUM_MQ];
  bit req_resend[NUM_TLBS][NUM_MQ];

  // Walks by serial number
  int walk_ctx[int];
  bit [35:0] walk_vpn[int];
  bit [1:0] walk_acc[int];
  bit walk_user[int];
  bit [35:0] walk_s2root[int];
  int walk_serial = 1;
  int last_answer = 0;
  int answered_at[int];
  int walk_release = 0;

  typedef struct {
    int mshr;
    int serial;
    int ctx;
    bit [35:0] vpn;
    bit [1:0] acc;
    bit user;
    int due;
    bit mark;
    bit [CTX_W-1:0] ctx_word;
    bit cancelled;
    bit reply_cancel;
  } walk_t;
  walk_t walk_q[$];

  int inq_credit = SLICE_INQ_DEPTH;
  int ret_owed = 0;
  int pre_pending = 0;
  bit pre_seen;
  bit [TLB_ID_W-1:0] pre_dest;
  bit [MQ_ID_W-1:0] pre_mqid;

  // Epoch state seen by the requesters and by the walker
  bit [EPOCH_W-1:0] l1_epoch = 0;
  bit [EPOCH_W-1:0] walk_epoch = 0;
  bit l1_last_single = 0;
  bit [INVD_W-1:0] l1_last_desc = '0;

  // Shootdown driver
  bit [INVD_W-1:0] bc_list[$];
  int bc_index;
  int inv_state = 0;
  int inv_start;
  int inv_acks = 0;
  int inv_batches = 0;
  int inv_max_latency = 0;

  // Statistics
  int n_sent = 0;
  int n_ret = 0;
  int n_hits = 0;
  int n_fwd = 0;
  int n_faults = 0;
  int n_drops = 0;
  int n_walks = 0;
  int n_ras = 0;
  int ras_cycle_q[$];
  bit [RASE_W-1:0] ras_event_q[$];
  int ras_count_q[$];
  int ras_total = 0;
  int n_splinter = 0;
  int min_hit_latency = 1000;

  // Knobs
  int p_req = 60;
  int p_inv_pm = 5;
  int p_ready = 70;
  int p_credit = 67;
  int s0_lookups = 0;
  int walk_lat_min = 4;
  int walk_lat_max = 40;
  int p_error = 2;
  bit traffic_on = 1;
  bit inv_on = 1;
  int fixed_ctx = -1;
  int fixed_vpn = -1;

  // Miss-wait measurement: fresh pages never hit, hot keys fault for every
  // access type so that their MSHRs walk again for each waiter class
  int fresh_pct = 0;
  int hot_pct = 0;
  int hot_ctx[$];
  bit [35:0] hot_key[$];
  int max_answer = 0;
  int max_walk = 0;
  int max_park = 0;
  int n_parked = 0;
  int park_at[int];
  int park_key;
  int walk_age[8];

  // Sweep measurement
  int filter_start[4];
  bit filter_busy[4];
  int sweep_max = 0;
  int sweeps_done = 0;
  int filter_installs = 0;
  int filter_ends = 0;
  int filter_max = 0;
  int hot_vpn[$];

  // Fill-window probes: cycles of the walk result, the fill of the page and
  // the second miss in S3, all sampled at the same edge
  bit win_on = 0;
  bit [35:0] win_vpn;
  int win_result;
  int win_fill;
  int win_s3;
  bit win_refused;

  // Stale-window probes: joins to an old record and stale answers per request
  int stale_joins = 0;
  int stale_window_s3 = 0;
  int dir_drops[NUM_TLBS][NUM_MQ];

  // Fill-clear probes: cycle and way of the fill and the store's S2 cycle
  bit fc_on = 0;
  bit [35:0] fc_vpn;
  int fc_fill;
  int fc_fill_way;
  int fc_s2;

  // Clear-kind probes: the first read of the victim way's set once the fill's
  // walk is held, and whether that read found the victim entry valid
  bit cf_on = 0;
  int cf_set;
  int cf_way;
  int cf_ctx;
  bit [35:0] cf_victim;
  int cf_read;
  bit cf_found;

  // Answer-only marks: a request is marked by a descriptor that retires its
  // context while it is open, and may be marked by any descriptor that
  // crosses it in the slice
  bit req_mmark[NUM_TLBS][NUM_MQ];
  bit req_anybc[NUM_TLBS][NUM_MQ];
  bit req_answering[NUM_TLBS][NUM_MQ];
  bit walk_ao[int];
  bit written_serial[int];
  int n_ao = 0;
  int n_reloads = 0;
  int n_marked = 0;
  bit dir_ao[NUM_TLBS][NUM_MQ];
  bit dir_mmark[NUM_TLBS][NUM_MQ];

  // Place of a tracked request in each broadcast cycle
  bit mk_on = 0;
  int mk_tlb;
  int mk_mq;
  int mk_seen[string];
  string mk_last;

  // Orphan bits as the L1 drives them, the slice's registered copy in the
  // cycle just sampled, and the copy seen when each answer was announced
  bit orphaned[NUM_TLBS][NUM_MQ];
  int orphan_at[NUM_TLBS][NUM_MQ];
  int orphan_clear_at[NUM_TLBS][NUM_MQ];
  int orphan_free_at[NUM_TLBS][NUM_MQ];
  bit [NUM_TLBS*MQ_ENTRIES-1:0] orphan_last = '0;
  bit [NUM_TLBS*MQ_ENTRIES-1:0] slice_orphan = '0;
  bit expect_cancel[NUM_TLBS][NUM_MQ];
  int p_orphan_pm = 0;
  int cancel_reply = 0;
  int ready_from = -1;
  int n_cancelled = 0;
  int n_orphaned = 0;
  int n_wcancel = 0;
  int n_late_orphan = 0;
  bit walk_cancelled[int];
  int dead_head_age = 0;
  int max_dead_head = 0;
  int dir_pre_at[NUM_TLBS][NUM_MQ];

  // Directed-test probes
  int dir_serial[NUM_TLBS][NUM_MQ];
  bit [1:0] dir_status[NUM_TLBS][NUM_MQ];
  bit dir_done[NUM_TLBS][NUM_MQ];

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // Fault injection by hierarchical reference

  task automatic flip_ram(int way, int set, int bit_index);
    case (way)
      0: dut.g_way[0].u_ram.mem[set][bit_index] = ~dut.g_way[0].u_ram.mem[set][bit_index];
      1: dut.g_way[1].u_ram.mem[set][bit_index] = ~dut.g_way[1].u_ram.mem[set][bit_index];
      2: dut.g_way[2].u_ram.mem[set][bit_index] = ~dut.g_way[2].u_ram.mem[set][bit_index];
      3: dut.g_way[3].u_ram.mem[set][bit_index] = ~dut.g_way[3].u_ram.mem[set][bit_index];
      4: dut.g_way[4].u_ram.mem[set][bit_index] = ~dut.g_way[4].u_ram.mem[set][bit_index];
      5: dut.g_way[5].u_ram.mem[set][bit_index] = ~dut.g_way[5].u_ram.mem[set][bit_index];
      6: dut.g_way[6].u_ram.mem[set][bit_index] = ~dut.g_way[6].u_ram.mem[set][bit_index];
      default: dut.g_way[7].u_ram.mem[set][bit_index] = ~dut.g_way[7].u_ram.mem[set][bit_index];
    endcase
  endtask

  function automatic bit entry_valid(int way, int set);
    return dut.l2_valid_a_q[way][set] && dut.l2_valid_b_q[way][set];
  endfunction

  function automatic bit [149:0] ram_word(int way, int set);
    case (way)
      0: return dut.g_way[0].u_ram.mem[set];
      1: return dut.g_way[1].u_ram.mem[set];
      2: return dut.g_way[2].u_ram.mem[set];
      3: return dut.g_way[3].u_ram.mem[set];
      4: return dut.g_way[4].u_ram.mem[set];
      5: return dut.g_way[5].u_ram.mem[set];
      6: return dut.g_way[6].u_ram.mem[set];
      default: return dut.g_way[7].u_ram.mem[set];
    endcase
  endfunction

  // Count the valid 4 KiB entries holding a page of context c
  function automatic int copies_of(int c, bit [35:0] vpn);
    int n = 0;
    for (int w = 0; w < 6; w++) begin
      bit [149:0] e = ram_word(w, int'(vpn[6:0]));
      if (entry_valid(
              w, int'(vpn[6:0])
          ) && e[102:67] == vpn && e[29:18] == ctx_tagid[c] && e[17:2] == ctx_vmid[c] &&
              e[1:0] == ctx_mode[c])
        n++;
    end
    return n;
  endfunction

  // Request builders

  function automatic bit [SREQ_W-1:0] make_req(int tlb, int mq, int c, bit [35:0] vpn,
                                               bit [1:0] acc, bit user);
    bit [MREQ_W-1:0] m = '0;
    m[MREQ_MQID_LSB+:MQ_ID_W] = MQ_ID_W'(mq);
    m[MREQ_VPN_LSB+:PN_W] = vpn;
    m[MREQ_ACC_LSB+:ACC_W] = acc;
    m[MREQ_USER_LSB] = user;
    m[MREQ_CORE_LSB+:CORE_W] = CORE_W'(tlb / 2);
    m[MREQ_CTX_LSB+:CTX_W] = ctx_word(c);
    return {TLB_ID_W'(tlb), m};
  endfunction

  // Queue of directed requests {tlb, mq, ctx, vpn index, acc, user}
  typedef struct {
    int tlb;
    int mq;
    int c;
    bit [35:0] vpn;
    bit [1:0] acc;
    bit user;
    int at;
    bit dead;
  } dreq_t;
  dreq_t dreq_q[$];

  // Pick a request to send this cycle, or none
  function automatic bit pick_request(output int tlb, output int mq);
    // Resends first
    for (int t = 0; t < NUM_TLBS; t++)
    for (int q = 0; q < NUM_MQ; q++)
    if (req_open[t][q] && req_resend[t][q]) begin
      tlb = t;
      mq  = q;
      return 1;
    end
    return 0;
  endfunction

  // Main clocked process: sample at the edge, drive with NBAs

  bit in_reset = 1;
  int reset_at[$];

  always @(posedge clk) tick();

  // One clock edge: sample outputs, then drive inputs with NBAs
  task automatic tick();
    int t, q, c;
    bit [35:0] v;
    bit [1:0] acc;
    bit user;
    bit sent;

    cycle++;

    // Defaults
    sreq_valid <= 1'b0;
    wrsp_valid <= 1'b0;
    ret_credit <= 1'b0;
    sdn_bc_valid <= 1'b0;
    sdn_bc_first <= 1'b0;
    sdn_bc_last <= 1'b0;
    sdn_bc_single <= 1'b0;
    wreq_ready <= (ready_from >= 0) ? (cycle >= ready_from) : (($urandom % 100) < p_ready);

    if (!in_reset) begin
      // Credits returned by the slice
      if (sreq_credit) inq_credit++;
      if (inq_credit > SLICE_INQ_DEPTH) fail("input credit overflow");

      // Return records, then this cycle's notice
      if (pre_seen && !ret_valid) fail("notice without a record");
      if (ret_valid && !pre_seen) fail("record without a notice");
      // The slice registered the bits of two cycles ago
      slice_orphan = orphan_last;
      orphan_last  = l1_orphan;

      if (ret_valid) begin
        check_return();
        // An orphaned entry frees on its one answer, whatever it is
        if (orphaned[ret_dest][ret_mqid]) begin
          req_open[ret_dest][ret_mqid] = 0;
          req_resend[ret_dest][ret_mqid] = 0;
          orphan_clear_at[ret_dest][ret_mqid] = cycle + 1 + ($urandom % 3);
        end
      end
      pre_seen = 0;
      if (ret_pre_valid) begin
        pre_seen = 1;
        pre_dest = ret_pre_dest;
        pre_mqid = ret_pre_mqid;
        req_answering[ret_pre_dest][ret_pre_mqid] = 1;
        expect_cancel[ret_pre_dest][ret_pre_mqid] = slice_orphan[{ret_pre_dest, ret_pre_mqid}];
        dir_pre_at[ret_pre_dest][ret_pre_mqid] = cycle - 1;
        ret_owed++;
      end

      // Give back return credits after a random delay
      if (ret_owed > 0 && ($urandom % 100) < p_credit) begin
        ret_credit <= 1'b1;
        ret_owed--;
      end

      // Walker: accept requests
      if (wreq_valid && wreq_ready) accept_walk();

      // Walker: cancel the walks whose MSHR raises its bit, and answer them
      // with CANCELLED within 13 cycles when so told
      for (int i = 0; i < walk_q.size(); i++) begin
        if (wcancel[walk_q[i].mshr] && !walk_q[i].cancelled) begin
          walk_q[i].cancelled = 1;
          walk_cancelled[walk_q[i].serial] = 1;
          n_wcancel++;
          if (cancel_reply == 1 || (cancel_reply == 2 && $urandom % 2 == 0)) begin
            walk_q[i].due = cycle + 1 + ($urandom % 13);
            walk_q[i].reply_cancel = 1;
          end
        end
      end

      // Mark pending walks and open requests by this cycle's descriptor
      if (sdn_bc_valid) begin
        if (mk_on) locate_marked();
        for (int i = 0; i < walk_q.size(); i++) begin
          if (desc_marks(sdn_bc_desc, walk_q[i].ctx_word)) walk_q[i].mark = 1;
        end
        for (int tt = 0; tt < NUM_TLBS; tt++)
        for (int qq = 0; qq < NUM_MQ; qq++)
        if (req_open[tt][qq] && !req_answering[tt][qq]) begin
          if (!req_resend[tt][qq]) req_anybc[tt][qq] = 1;
          if (desc_marks(sdn_bc_desc, ctx_word(req_ctx[tt][qq]))) req_mmark[tt][qq] = 1;
        end
      end

      // No array write of an answer-only walk result
      if (dut.l2_fill_s0) begin
        int fs = int'(dut.ms_fill_rec[RREC_FIPA_LSB+:32]);
        if (walk_ao.exists(fs) && walk_ao[fs]) fail($sformatf("answer-only walk %0d written", fs));
        if (walk_cancelled.exists(fs)) fail($sformatf("cancelled walk %0d written", fs));
        written_serial[fs] = 1;
      end

      // Walker: answer one walk whose time has come
      for (int i = 0; i < walk_q.size(); i++) begin
        if (walk_q[i].due <= cycle && walk_release <= cycle) begin
          answer_walk(walk_q[i]);
          walk_q.delete(i);
          break;
        end
      end

      // Error events
      if (ras_valid) begin
        n_ras++;
        if (ras_event[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_L2_PARITY) fail("wrong RAS class");
        ras_cycle_q.push_back(cycle);
        ras_event_q.push_back(ras_event);
        ras_count_q.push_back(int'(ras_count));
        ras_total += int'(ras_count);
        if (ras_count == 0) fail("parity event with a count of zero");
      end

      // Shootdown driver
      run_shootdown();

      // Walk and park times of the miss path
      for (int m = 0; m < 8; m++) begin
        if (dut.u_mshr.ms_valid_q[m] && dut.u_mshr.ms_state_q[m] != 2'd2) walk_age[m]++;
        else walk_age[m] = 0;
        if (walk_age[m] > max_walk) max_walk = walk_age[m];
      end
      park_key = {dut.l2_req_s3[SREQ_SRC_LSB+:TLB_ID_W], dut.l2_req_s3[MREQ_MQID_LSB+:MQ_ID_W]};
      if (dut.u_mshr.s3_park && !dut.l2_replay_s3) begin
        park_at[park_key] = cycle;
        n_parked++;
      end
      if (dut.l2_lk_s3 && dut.l2_replay_s3 && !dut.u_mshr.s3_park) begin
        if (!park_at.exists(park_key)) fail("replay of a request that was not parked");
        else begin
          if (cycle - park_at[park_key] > max_park) max_park = cycle - park_at[park_key];
          park_at.delete(park_key);
        end
      end

      // Refuse any window join to a record older than the slice epoch
      if (dut.u_mshr.s3_merge && !dut.u_mshr.ms_open_q[dut.u_mshr.ms_match_idx] &&
          (dut.u_mshr.ms_rec_q[dut.u_mshr.ms_match_idx][RREC_EPOCH_LSB+:EPOCH_W] !=
           dut.u_mshr.slice_epoch || dut.u_mshr.bc_valid)) begin
        stale_joins++;
        fail($sformatf("miss joined MSHR %0d, whose record is older than the slice epoch",
                       dut.u_mshr.ms_match_idx));
      end

      // Fill-clear probes
      if (fc_on) begin
        if (dut.l2_fill_s0 && dut.ms_fill_vpn == fc_vpn && fc_fill < 0) begin
          fc_fill = cycle;
          fc_fill_way = int'(dut.l2_fill_way);
        end
        if (dut.l2_lookup_s2 && dut.l2_req_s2[SREQ_SRC_LSB+:TLB_ID_W] == TLB_ID_W'(3) && fc_s2 < 0)
          fc_s2 = cycle;
      end

      // Clear-kind probes
      if (cf_on && cf_read < 0 && way_read(cf_way, cf_set)) begin
        cf_read  = cycle;
        cf_found = holds_page(cf_way, cf_set, cf_ctx, cf_victim);
      end

      // Fill-window probes
      if (win_on) begin
        if (dut.u_mshr.rsp_take && dut.u_mshr.ms_vpn_q[dut.u_mshr.wrsp_mshr[2:0]] == win_vpn &&
            win_result < 0)
          win_result = cycle;
        if (dut.l2_fill_s0 && dut.ms_fill_vpn == win_vpn && win_fill < 0) win_fill = cycle;
        if (dut.l2_lk_s3 && dut.l2_req_s3[SREQ_SRC_LSB+:TLB_ID_W] == TLB_ID_W'(3) &&
            dut.l2_req_s3[MREQ_MQID_LSB+:MQ_ID_W] == MQ_ID_W'(3) && win_s3 < 0) begin
          win_s3 = cycle;
          for (int m = 0; m < 8; m++)
          if (dut.u_mshr.ms_valid_q[m] && dut.u_mshr.ms_vpn_q[m] == win_vpn &&
              dut.u_mshr.ms_window[m] && !dut.u_mshr.ms_join_ok[m])
            win_refused = 1;
        end
        if (dut.l2_lk_s3 && dut.l2_req_s3[SREQ_SRC_LSB+:TLB_ID_W] == TLB_ID_W'(3)) begin
          for (int m = 0; m < 8; m++)
          if (dut.u_mshr.ms_valid_q[m] && dut.u_mshr.ms_vpn_q[m] == win_vpn &&
              dut.u_mshr.ms_window[m] &&
              dut.u_mshr.ms_rec_q[m][RREC_EPOCH_LSB+:EPOCH_W] != dut.u_mshr.slice_epoch)
            stale_window_s3++;
        end
      end

      // Sweep measurement
      if (dut.l2_lookup_s0) s0_lookups++;
      for (int f = 0; f < 4; f++) begin
        if (!filter_busy[f] && dut.u_inv.inv_fst_q[f] == 2'd1) begin
          filter_busy[f]  = 1;
          filter_start[f] = cycle;
          filter_installs++;
        end else if (filter_busy[f] && dut.u_inv.inv_fst_q[f] != 2'd1) begin
          filter_busy[f] = 0;
          filter_ends++;
          if (cycle - filter_start[f] > filter_max) filter_max = cycle - filter_start[f];
          if (dut.u_inv.inv_swept_q[f] == 8'd128) begin
            sweeps_done++;
            if (cycle - filter_start[f] > sweep_max) sweep_max = cycle - filter_start[f];
          end
        end
      end

      // Send one request if a credit is free
      sent = 0;
      if (inq_credit > 0) begin
        if (pick_request(t, q)) begin
          sent = 1;
          req_resend[t][q] = 0;
        end else if (dreq_q.size() > 0 && cycle >= dreq_q[0].at && !orphaned[dreq_q[0].tlb][dreq_q[0].mq]
                     && cycle >= orphan_free_at[dreq_q[0].tlb][dreq_q[0].mq]) begin
          dreq_t d;
          d = dreq_q.pop_front();
          t = d.tlb;
          q = d.mq;
          if (d.dead) orphan_at[t][q] = cycle;
          if (req_open[t][q]) fail("directed request on a busy ID");
          req_open[t][q] = 1;
          req_ctx[t][q] = d.c;
          req_vpn[t][q] = d.vpn;
          req_acc[t][q] = d.acc;
          req_user[t][q] = d.user;
          req_start[t][q] = cycle;
          dir_done[t][q] = 0;
          dir_drops[t][q] = 0;
          req_mmark[t][q] = 0;
          req_anybc[t][q] = 0;
          sent = 1;
        end else if (traffic_on && ($urandom % 100) < p_req) begin
          t = $urandom % NUM_TLBS;
          q = $urandom % NUM_MQ;
          if (hot_vpn.size() > 0) t = t | 1;
          if (!req_open[t][q] && !orphaned[t][q] && cycle >= orphan_free_at[t][q]) begin
            c = (fixed_ctx >= 0) ? fixed_ctx : $urandom % NUM_CTX;
            v = vpn_pool[(fixed_vpn>=0)?fixed_vpn : $urandom%NUM_VPN];
            if (t % 2 == 0) acc = ACC_FETCH;
            else acc = ($urandom % 3 == 0) ? ACC_STORE : ACC_LOAD;
            user = ($urandom % 4 == 0);
            if (hot_vpn.size() > 0) begin
              v = vpn_pool[hot_vpn[$urandom%hot_vpn.size()]];
              acc = ACC_LOAD;
              user = 0;
            end
            if (($urandom % 100) < fresh_pct) begin
              v = {$urandom, $urandom} & 36'hfffffffff;
            end else if (hot_key.size() > 0 && ($urandom % 100) < hot_pct) begin
              int k = $urandom % hot_key.size();
              c = hot_ctx[k];
              v = hot_key[k];
            end
            req_open[t][q] = 1;
            req_ctx[t][q] = c;
            req_vpn[t][q] = v;
            req_acc[t][q] = acc;
            req_user[t][q] = user;
            req_start[t][q] = cycle;
            req_mmark[t][q] = 0;
            req_anybc[t][q] = 0;
            sent = 1;
          end
        end
      end
      if (sent) begin
        sreq_valid <= 1'b1;
        // A resent miss keeps its mark, as the miss queue does
        sreq <= make_req(t, q, req_ctx[t][q], req_vpn[t][q], req_acc[t][q], req_user[t][q]) |
            (SREQ_W'(req_mmark[t][q]) << (SREQ_MREQ_LSB + MREQ_MARK_LSB));
        if (req_mmark[t][q]) req_anybc[t][q] = 1;
        req_sent_at[t][q] = cycle;
        inq_credit--;
        n_sent++;
      end

      // Orphan random open requests that the slice holds
      if (p_orphan_pm > 0 && ($urandom % 1000) < p_orphan_pm) begin
        int tt = $urandom % NUM_TLBS;
        int qq = $urandom % NUM_MQ;
        if (req_open[tt][qq] && orphan_at[tt][qq] < 0 && !orphaned[tt][qq]) orphan_at[tt][qq] = cycle;
      end

      // Raise an orphan bit only while its request is at the slice, and drop
      // it after the answer
      for (int tt = 0; tt < NUM_TLBS; tt++)
      for (int qq = 0; qq < NUM_MQ; qq++) begin
        if (orphan_at[tt][qq] >= 0 && cycle >= orphan_at[tt][qq]) begin
          if (req_open[tt][qq] && !req_resend[tt][qq] && !orphaned[tt][qq]) begin
            orphaned[tt][qq] = 1;
            n_orphaned++;
            if (req_answering[tt][qq]) n_late_orphan++;
          end
          orphan_at[tt][qq] = -1;
        end
        if (orphaned[tt][qq] && orphan_clear_at[tt][qq] >= 0 && cycle >= orphan_clear_at[tt][qq]) begin
          orphaned[tt][qq] = 0;
          orphan_clear_at[tt][qq] = -1;
          orphan_free_at[tt][qq] = cycle + 2;
        end
        l1_orphan[tt*MQ_ENTRIES+qq] <= orphaned[tt][qq];
      end

      // Time a dead head of the park queue
      if (dut.u_mshr.rp_count_q != 0 && !dut.u_mshr.rp_pop &&
          slice_orphan[{dut.u_mshr.rp_head_req[SREQ_SRC_LSB+:TLB_ID_W],
                        dut.u_mshr.rp_head_req[MREQ_MQID_LSB+:MQ_ID_W]}]) begin
        dead_head_age++;
        if (dead_head_age > max_dead_head) max_dead_head = dead_head_age;
      end else begin
        dead_head_age = 0;
      end

      // Watchdog on every open request
      for (int tt = 0; tt < NUM_TLBS; tt++)
      for (int qq = 0; qq < NUM_MQ; qq++)
      if (req_open[tt][qq] && cycle - req_start[tt][qq] > REQ_TIMEOUT) begin
        $display("TEST FAILED: request %0d/%0d unanswered for %0d cycles", tt, qq, REQ_TIMEOUT);
        $finish;
      end
    end

    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: cycle limit reached");
      $finish;
    end
  endtask

  // Return checker

  task automatic check_return();
    int t = ret_dest;
    int q = ret_mqid;
    int c;
    bit [35:0] v;
    map_t m;
    bit [1:0] status = ret_rec[RREC_STATUS_LSB+:STATUS_W];
    int serial = int'(ret_rec[RREC_FIPA_LSB+:32]);
    bit [EPOCH_W-1:0] ep = ret_rec[RREC_EPOCH_LSB+:EPOCH_W];
    bit covers;
    bit accept;
    n_ret++;
    if (ret_dest != pre_dest || ret_mqid != pre_mqid) fail("record does not match its notice");
    if (!req_open[t][q]) begin
      fail($sformatf("return to %0d/%0d with no request", t, q));
      return;
    end
    if (cycle - req_start[t][q] > max_answer) max_answer = cycle - req_start[t][q];
    if (req_resend[t][q]) fail("return to a request waiting to be re-sent");
    c = req_ctx[t][q];
    v = req_vpn[t][q];
    dir_status[t][q] = status;
    dir_serial[t][q] = serial;
    dir_done[t][q] = 1;

    // CANCELLED exactly when the slice saw the orphan bit as it announced
    // the answer
    if (status == STATUS_CANCELLED && !expect_cancel[t][q])
      fail($sformatf("CANCELLED to %0d/%0d, which was not orphaned", t, q));
    if (status != STATUS_CANCELLED && expect_cancel[t][q])
      fail($sformatf("orphaned request %0d/%0d answered with status %0d", t, q, status));
    expect_cancel[t][q] = 0;
    if (status == STATUS_CANCELLED) begin
      n_cancelled++;
      req_answering[t][q] = 0;
      req_open[t][q] = 0;
      return;
    end

    // Answer-only flag: set on every walk answer to a marked request, never
    // on a hit, and only for a request that a descriptor crossed
    req_answering[t][q] = 0;
    dir_ao[t][q] = ret_rec[RREC_AO_LSB];
    dir_mmark[t][q] = req_mmark[t][q];
    if (ret_rec[RREC_AO_LSB]) n_ao++;
    if (req_mmark[t][q]) n_marked++;
    if (serial == 0 && ret_rec[RREC_AO_LSB]) fail("hit returned with the answer-only flag");
    if (serial != 0 && req_mmark[t][q] && !ret_rec[RREC_AO_LSB])
      fail($sformatf("walk %0d answered marked request %0d/%0d without the answer-only flag",
                     serial, t, q));
    if (ret_rec[RREC_AO_LSB] && !req_anybc[t][q])
      fail($sformatf("answer-only flag on request %0d/%0d that no descriptor crossed", t, q));

    // Walk results must come from a walk of this request's key
    if (serial != 0) begin
      if (!walk_ctx.exists(serial)) fail("record names an unknown walk");
      else if (walk_ctx[serial] != c || walk_vpn[serial] != v)
        fail($sformatf("walk %0d result sent to request of another key", serial));
    end

    if (status != STATUS_OK) begin
      n_faults++;
      if (serial == 0) fail("fault without a walk");
      else if (walk_acc[serial] != req_acc[t][q] || walk_user[serial] != req_user[t][q])
        fail("fault delivered to a request of another access type or privilege");
      req_open[t][q] = 0;
      return;
    end

    // Apply the requester's epoch rule
    covers = pst_inv_covers_tlb(
        l1_last_desc,
        ctx_mode[c],
        ctx_vmid[c],
        ctx_tagid[c],
        ret_rec[RREC_GLOBAL_LSB],
        v,
        ret_rec[RREC_GSIZE_LSB+:SIZE_W]
    );
    accept = pst_epoch_accept(ep, l1_epoch, l1_last_single, covers);

    if (serial == 0) begin
      n_hits++;
      // The notice came one cycle before this record
      if (cycle - 2 - req_sent_at[t][q] < min_hit_latency)
        min_hit_latency = cycle - 2 - req_sent_at[t][q];
      if (ret_rec[RREC_GSIZE_LSB+:SIZE_W] != ret_rec[RREC_SIZE_LSB+:SIZE_W])
        fail("hit on a splintered entry");
      if (!perm_ok(
              ret_rec[RREC_PERM_LSB+:PERM_W],
              ret_rec[RREC_DIRTY_LSB],
              req_acc[t][q],
              req_user[t][q],
              1
          ))
        fail("hit returned although the request fails its permission check");
    end else begin
      n_fwd++;
    end

    if (!accept) begin
      n_drops++;
      dir_drops[t][q]++;
      req_resend[t][q] = 1;
      return;
    end

    m = map_of(c, v);
    if (!m.present || m.size != ret_rec[RREC_SIZE_LSB+:SIZE_W] ||
        m.gsize != ret_rec[RREC_GSIZE_LSB+:SIZE_W] || m.is_global != ret_rec[RREC_GLOBAL_LSB] ||
        m.ppn != ret_rec[RREC_PPN_LSB+:PN_W] || m.perm != ret_rec[RREC_PERM_LSB+:PERM_W] ||
        m.mt != ret_rec[RREC_MT_LSB+:MT_W])
      fail($sformatf(
           "stale or wrong translation: ctx %0d vpn %h serial %0d epoch %0d (now %0d) ppn %h want %h",
           c,
           v,
           serial,
           ep,
           l1_epoch,
           ret_rec[RREC_PPN_LSB+:PN_W],
           m.ppn
           ));
    req_open[t][q] = 0;
  endtask

  // Behavioural walker

  task automatic accept_walk();
    walk_t w;
    w.mshr = wreq[MREQ_MQID_LSB+:MQ_ID_W];
    w.ctx = find_ctx(wreq[MREQ_CTX_LSB+:CTX_W]);
    w.vpn = wreq[MREQ_VPN_LSB+:PN_W];
    w.acc = wreq[MREQ_ACC_LSB+:ACC_W];
    w.user = wreq[MREQ_USER_LSB];
    w.serial = walk_serial++;
    w.due = cycle + walk_lat_min + ($urandom % (walk_lat_max - walk_lat_min + 1));
    w.mark = wreq[MREQ_MARK_LSB];
    w.ctx_word = wreq[MREQ_CTX_LSB+:CTX_W];
    if (w.ctx < 0) fail("walk request with an unknown context");
    // Allow the root of a miss taken before the hypervisor moved the root
    if (wreq[MREQ_CTX_LSB+CTX_S2ROOT_LSB+:PN_W] != ctx_s2root[w.ctx] &&
        !(ctx_s2root_moved[w.ctx] &&
          wreq[MREQ_CTX_LSB+CTX_S2ROOT_LSB+:PN_W] == ctx_s2root_prev[w.ctx]))
      fail("walk request lost the stage-2 root");
    walk_ctx[w.serial]  = w.ctx;
    walk_vpn[w.serial]  = w.vpn;
    walk_acc[w.serial]  = w.acc;
    walk_user[w.serial] = w.user;
    walk_q.push_back(w);
    walk_s2root[w.serial] = wreq[MREQ_CTX_LSB+CTX_S2ROOT_LSB+:PN_W];
    n_walks++;
  endtask

  task automatic answer_walk(walk_t w);
    map_t m = map_of(w.ctx, w.vpn);
    bit [RREC_W-1:0] r = '0;
    r[RREC_FIPA_LSB+:32] = 32'(w.serial);
    r[RREC_EPOCH_LSB+:EPOCH_W] = walk_epoch;
    r[RREC_AO_LSB] = w.mark;
    walk_ao[w.serial] = w.mark;
    if (w.reply_cancel) begin
      r[RREC_STATUS_LSB+:STATUS_W] = STATUS_CANCELLED;
    end else if (($urandom % 100) < p_error) begin
      r[RREC_STATUS_LSB+:STATUS_W] = STATUS_ERROR;
      r[RREC_FCAUSE_LSB+:CAUSE_W]  = CAUSE_BUS_ERROR;
    end else if (!m.present) begin
      r[RREC_STATUS_LSB+:STATUS_W] = STATUS_FAULT;
      r[RREC_FCAUSE_LSB+:CAUSE_W]  = CAUSE_NOT_PRESENT;
    end else if (!perm_ok(m.perm, 1, w.acc, w.user, 0)) begin
      r[RREC_STATUS_LSB+:STATUS_W] = STATUS_FAULT;
      r[RREC_FCAUSE_LSB+:CAUSE_W]  = CAUSE_PERM_READ;
    end else begin
      r[RREC_STATUS_LSB+:STATUS_W] = STATUS_OK;
      r[RREC_SIZE_LSB+:SIZE_W] = m.size;
      r[RREC_GSIZE_LSB+:SIZE_W] = m.gsize;
      if (m.gsize != m.size) n_splinter++;
      r[RREC_GLOBAL_LSB] = m.is_global;
      r[RREC_PPN_LSB+:PN_W] = m.ppn;
      r[RREC_PERM_LSB+:PERM_W] = m.perm;
      r[RREC_MT_LSB+:MT_W] = m.mt;
      // A store walk sets D in the tables
      if (w.acc == ACC_STORE) begin
        dirty_set[page_key(w.ctx, m.is_global, w.vpn, m.gsize,
                           gen_of(w.ctx, m.is_global, w.vpn, m.gsize))] = 1;
        r[RREC_DIRTY_LSB] = 1'b1;
      end else begin
        r[RREC_DIRTY_LSB] = m.dirty;
      end
    end
    last_answer = cycle;
    answered_at[w.serial] = cycle;
    wrsp_valid <= 1'b1;
    wrsp_mshr  <= MSHR_ID_W'(w.mshr);
    wrsp_rec   <= r;
  endtask

  // Shootdown driver: edit the tables and broadcast in the same cycle

  function automatic bit [INVD_W-1:0] random_desc();
    bit [INVD_W-1:0] d = '0;
    int c = $urandom % NUM_CTX;
    int r = $urandom % 20;
    bit [3:0] ty;
    if (r < 7) ty = (ctx_mode[c] == MODE_HOST) ? INV_HOST_VA : INV_GUEST_VA;
    else if (r < 19) ty = 4'($urandom % 8);
    else ty = 4'(8 + $urandom % 8);
    d[INVD_TYPE_LSB+:INV_TYPE_W] = ty;
    d[INVD_PAGE_LSB+:PN_W] = vpn_pool[$urandom%NUM_VPN];
    d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[c];
    d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[c];
    return d;
  endfunction

  // Start a batch from bc_list
  task automatic start_batch();
    bc_index  = 0;
    inv_state = 1;
  endtask

  task automatic run_shootdown();
    case (inv_state)
      0: begin
        if (inv_on && !old_fill && ($urandom % 1000) < p_inv_pm) begin
          int n = 1 + (($urandom % 4 == 0) ? $urandom % 3 : 0);
          bc_list.delete();
          for (int i = 0; i < n; i++) bc_list.push_back(random_desc());
          start_batch();
        end
      end
      default: ;
    endcase
    if (inv_state == 1) begin
      bit [INVD_W-1:0] d = bc_list[bc_index];
      if (bc_index == 0) begin
        // Edit the tables for the whole batch as its first descriptor leaves
        foreach (bc_list[i]) hist.push_back(bc_list[i]);
        l1_epoch = l1_epoch + 1'b1;
        l1_last_single = (bc_list.size() == 1);
        l1_last_desc = bc_list[0];
        inv_start = cycle;
        inv_batches++;
      end
      sdn_bc_valid  <= 1'b1;
      sdn_bc_desc   <= d;
      sdn_bc_epoch  <= l1_epoch;
      sdn_bc_first  <= (bc_index == 0);
      sdn_bc_last   <= (bc_index == bc_list.size() - 1);
      sdn_bc_single <= (bc_list.size() == 1);
      bc_index++;
      if (bc_index == bc_list.size()) inv_state = 2;
    end else if (inv_state == 2) begin
      // The walker takes the new epoch after the last descriptor
      walk_epoch = l1_epoch;
      inv_state  = 3;
    end else if (inv_state == 3) begin
      if (inv_ack) begin
        inv_acks++;
        if (cycle - inv_start > inv_max_latency) inv_max_latency = cycle - inv_start;
        inv_state = 4;
      end else if (cycle - inv_start > 2000) begin
        $display("TEST FAILED: no acknowledgment for a batch after 2000 cycles");
        $finish;
      end
    end else if (inv_state == 4) begin
      if (inv_ack) fail("second acknowledgment for one batch");
      inv_state = 0;
    end
  endtask

  // Reset handling

  task automatic apply_reset(int cycles);
    in_reset = 1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    // Abandon everything outstanding
    for (int t = 0; t < NUM_TLBS; t++)
      for (int q = 0; q < NUM_MQ; q++) begin
        req_open[t][q]   = 0;
        req_resend[t][q] = 0;
        req_answering[t][q] = 0;
      end
    walk_q.delete();
    if (inv_state == 1 || inv_state == 2 || inv_state == 3) inv_batches--;
    inq_credit = SLICE_INQ_DEPTH;
    ret_owed = 0;
    pre_seen = 0;
    l1_epoch = 0;
    walk_epoch = 0;
    l1_last_single = 0;
    l1_last_desc = '0;
    inv_state = 0;
    dreq_q.delete();
    clear_orphans();
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 0;
  endtask

  // Drop every orphan bit
  task automatic clear_orphans();
    for (int t = 0; t < NUM_TLBS; t++)
      for (int q = 0; q < NUM_MQ; q++) begin
        orphaned[t][q] = 0;
        orphan_at[t][q] = -1;
        orphan_clear_at[t][q] = -1;
        orphan_free_at[t][q] = 0;
        expect_cancel[t][q] = 0;
      end
    l1_orphan <= '0;
    orphan_last = '0;
    slice_orphan = '0;
  endtask

  // Wait until nothing is outstanding
  task automatic drain(int limit);
    int start = cycle;
    bit busy;
    do begin
      @(posedge clk);
      busy = (dreq_q.size() != 0) || (walk_q.size() != 0) || inv_state != 0;
      for (int t = 0; t < NUM_TLBS; t++)
        for (int q = 0; q < NUM_MQ; q++) busy |= req_open[t][q] || orphaned[t][q] || orphan_at[t][q] >= 0;
      if (cycle - start > limit) begin
        $display("TEST FAILED: drain did not finish in %0d cycles", limit);
        $finish;
      end
    end while (busy);
  endtask

  // Find a context and VPN whose page satisfies a condition
  function automatic bit find_key(int want, output int c_out, output int v_out);
    for (int c = 0; c < NUM_CTX; c++)
    for (int i = 0; i < NUM_VPN; i++) begin
      map_t m = map_of(c, vpn_pool[i]);
      bit   ok = 0;
      case (want)
        0: ok = m.present && !m.perm[PERM_W_BIT] && m.perm[PERM_U] && m.size == m.gsize;
        1: ok = m.present && m.perm[PERM_W_BIT] && m.perm[PERM_U] && !m.dirty && m.size == m.gsize;
        2:
        ok = m.present && m.perm[PERM_U] && m.size == SIZE_4K && m.gsize == SIZE_4K && !m.is_global
               && ctx_mode[c] != MODE_HOST;
        default: ok = 0;
      endcase
      if (ok) begin
        c_out = c;
        v_out = i;
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic push_req(int tlb, int mq, int c, bit [35:0] v, bit [1:0] acc, bit user);
    dreq_t d;
    d.tlb = tlb;
    d.mq = mq;
    d.c = c;
    d.vpn = v;
    d.acc = acc;
    d.user = user;
    d.at = 0;
    d.dead = 0;
    dreq_q.push_back(d);
  endtask

  function automatic bit desc_marks(bit [INVD_W-1:0] d, bit [CTX_W-1:0] x);
    return pst_inv_marks(d, x[CTX_MODE_LSB+:MODE_W], x[CTX_VMID_LSB+:VMID_W],
                         x[CTX_TAGID_LSB+:TAGID_W]);
  endfunction

  function automatic bit is_tracked(bit [SREQ_W-1:0] r);
    return r[SREQ_SRC_LSB+:TLB_ID_W] == TLB_ID_W'(mk_tlb) &&
        r[SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W] == MQ_ID_W'(mk_mq);
  endfunction

  // Record where the tracked request is in a broadcast cycle
  task automatic locate_marked();
    string where = "";
    if (!req_open[mk_tlb][mk_mq]) where = "answered";
    else if (sreq_valid && is_tracked(sreq)) where = "arriving";
    else if (dut.l2_replay_s0 && is_tracked(dut.ms_replay_req)) where = "replay S0";
    else if (dut.l2_new_s0 && is_tracked(dut.l2_inq_q[dut.l2_inq_head_q])) where = "S0";
    else if (dut.l2_lk_s1 && is_tracked(dut.l2_req_s1))
      where = dut.l2_replay_s1 ? "replay S1" : "S1";
    else if (dut.l2_lk_s2 && is_tracked(dut.l2_req_s2))
      where = dut.l2_replay_s2 ? "replay S2" : "S2";
    else if (dut.l2_lk_s3 && is_tracked(dut.l2_req_s3))
      where = dut.l2_replay_s3 ? "replay S3" : "S3";
    if (where == "") begin
      for (int i = 0; i < int'(dut.l2_inq_count_q); i++)
        if (is_tracked(dut.l2_inq_q[(int'(dut.l2_inq_head_q) + i) % SLICE_INQ_DEPTH]))
          where = "input queue";
    end
    if (where == "") begin
      for (int i = 0; i < int'(dut.u_mshr.rp_count_q); i++)
        if (is_tracked(dut.u_mshr.rp_req_q[(int'(dut.u_mshr.rp_head_q) + i) % NUM_REPLAYS]))
          where = "parked";
    end
    if (where == "") begin
      for (int w = 0; w < NUM_WAITERS; w++) begin
        if (dut.u_mshr.wt_valid_q[w] && dut.u_mshr.wt_dest_q[w] == TLB_ID_W'(mk_tlb) &&
            dut.u_mshr.wt_mqid_q[w] == MQ_ID_W'(mk_mq)) begin
          int m = dut.u_mshr.wt_mshr_q[w];
          if (dut.u_mshr.ms_state_q[m] == 2'd0)
            where = (wreq_valid && wreq_ready && dut.u_mshr.wq_idx_q == 3'(m)) ?
                "walk request taken" : "MSHR before its walk";
          else if (dut.u_mshr.ms_state_q[m] == 2'd1) where = "MSHR walking";
          else where = "MSHR holding its result";
        end
      end
    end
    if (where == "") where = "unknown";
    mk_last = where;
    if (mk_seen.exists(where)) mk_seen[where]++;
    else mk_seen[where] = 1;
  endtask

  // Directed tests

  // Two cores merge in one MSHR with different access types
  task automatic test_merge();
    int c, vi;
    int start;
    $display("[%0d] merge: store walk faults, merged load walks again", cycle);
    if (!find_key(0, c, vi)) begin
      fail("no read-only page in the pool");
      return;
    end
    p_error = 0;
    walk_lat_min = 60;
    walk_lat_max = 60;
    // Core 1 stores, then core 0 loads the same page
    push_req(3, 1, c, vpn_pool[vi], ACC_STORE, 1);
    push_req(1, 2, c, vpn_pool[vi], ACC_LOAD, 1);
    start = n_walks;
    drain(3000);
    if (!dir_done[3][1] || dir_status[3][1] != STATUS_FAULT) fail("store did not fault");
    if (!dir_done[1][2] || dir_status[1][2] != STATUS_OK)
      fail("merged load did not get a translation");
    if (dir_serial[3][1] == dir_serial[1][2]) fail("load was answered by the store's walk");
    if (n_walks - start != 2) fail($sformatf("expected two walks, saw %0d", n_walks - start));

    $display("[%0d] merge: load walk answers a merged store from another core", cycle);
    if (!find_key(1, c, vi)) begin
      fail("no writable clean page in the pool");
      return;
    end
    push_req(1, 3, c, vpn_pool[vi], ACC_LOAD, 0);
    push_req(5, 4, c, vpn_pool[vi], ACC_STORE, 0);
    start = n_walks;
    drain(3000);
    if (dir_serial[1][3] == 0 || dir_serial[1][3] != dir_serial[5][4])
      fail("merged store did not receive the load's walk result");
    if (n_walks - start != 1) fail($sformatf("expected one walk, saw %0d", n_walks - start));
    walk_lat_min = 4;
    walk_lat_max = 40;
  endtask

  // A lookup aligned cycle by cycle with a by-VA broadcast
  task automatic test_align();
    int c, vi;
    bit [INVD_W-1:0] d;
    if (!find_key(2, c, vi)) begin
      fail("no 4 KiB guest page in the pool");
      return;
    end
    p_error = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      int hits_before = n_hits;
      // Warm the entry
      push_req(1, 0, c, vpn_pool[vi], ACC_LOAD, 0);
      drain(3000);
      repeat (5) @(posedge clk);
      // Send the lookup and the broadcast offset cycles apart
      d = '0;
      d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_VA;
      d[INVD_PAGE_LSB+:PN_W] = vpn_pool[vi];
      d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[c];
      d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[c];
      bc_list.delete();
      bc_list.push_back(d);
      if (offset < 0) begin
        start_batch();
        repeat (-offset) @(posedge clk);
        push_req(1, 1, c, vpn_pool[vi], ACC_LOAD, 0);
      end else begin
        push_req(1, 1, c, vpn_pool[vi], ACC_LOAD, 0);
        repeat (offset) @(posedge clk);
        start_batch();
      end
      drain(3000);
      $display("[%0d] align offset %0d: status %0d serial %0d, hits %0d, drops so far %0d", cycle,
               offset, dir_status[1][1], dir_serial[1][1], n_hits - hits_before, n_drops);
    end

    // Walk result written while the broadcast arrives, then looked up again
    p_ready = 100;
    walk_lat_min = 1;
    walk_lat_max = 1;
    for (int offset = -3; offset <= 6; offset++) begin
      int walks;
      int first_serial;
      int first_answer;
      d[INVD_PAGE_LSB+:PN_W] = vpn_pool[vi];
      bc_list.delete();
      bc_list.push_back(d);
      // Remove the entry first, so that the lookup walks
      start_batch();
      drain(3000);
      bc_list.delete();
      bc_list.push_back(d);
      walk_release = cycle + 1000;
      walks = n_walks;
      first_serial = walk_serial;
      push_req(1, 2, c, vpn_pool[vi], ACC_LOAD, 0);
      while (n_walks == walks) @(posedge clk);
      repeat (5) @(posedge clk);
      // Release the walk and broadcast offset cycles apart
      walk_release = cycle + 4;
      repeat (4 + offset) @(posedge clk);
      start_batch();
      drain(3000);
      first_answer = answered_at[first_serial];
      push_req(1, 3, c, vpn_pool[vi], ACC_LOAD, 0);
      drain(3000);
      $display(
          "[%0d] fill race: broadcast %0d cycles after the walk result, first serial %0d, second serial %0d",
          cycle, inv_start - first_answer, dir_serial[1][2], dir_serial[1][3]);
    end
    walk_release = 0;

    // Walk result aligned with a slice flush while every filter is busy
    for (int offset = -3; offset <= 6; offset++) begin
      int walks;
      int first_serial;
      bit [INVD_W-1:0] flush;
      bit [INVD_W-1:0] other;
      d[INVD_PAGE_LSB+:PN_W] = vpn_pool[vi];
      bc_list.delete();
      bc_list.push_back(d);
      start_batch();
      drain(3000);
      // Occupy the filters with flushes of another VMID
      other = '0;
      other[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_PCID;
      other[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[4];
      other[INVD_VMID_LSB+:VMID_W] = ctx_vmid[4];
      for (int k = 0; k < 4; k++) begin
        bc_list.delete();
        bc_list.push_back(other);
        start_batch();
        while (inv_state != 0) @(posedge clk);
      end
      flush = '0;
      flush[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_GLOBAL;
      flush[INVD_VMID_LSB+:VMID_W] = ctx_vmid[c];
      bc_list.delete();
      bc_list.push_back(flush);
      walk_release = cycle + 1000;
      walks = n_walks;
      first_serial = walk_serial;
      push_req(1, 2, c, vpn_pool[vi], ACC_LOAD, 0);
      while (n_walks == walks) @(posedge clk);
      repeat (5) @(posedge clk);
      walk_release = cycle + 4;
      repeat (4 + offset) @(posedge clk);
      if (dut.u_inv.inv_free_any) fail("a filter was free before the flush");
      start_batch();
      drain(3000);
      push_req(1, 3, c, vpn_pool[vi], ACC_LOAD, 0);
      drain(3000);
      $display("[%0d] flush race: flush %0d cycles after the walk result, second serial %0d",
               cycle, inv_start - answered_at[first_serial], dir_serial[1][3]);
    end
    walk_release = 0;
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask

  // Saturating lookups with six back-to-back PCID flushes
  task automatic test_sweep();
    int start;
    int c = 2;
    p_error = 0;
    p_req = 100;
    fixed_ctx = c;
    inv_on = 0;
    for (int i = 0; i < NUM_VPN; i++) begin
      map_t m = map_of(c, vpn_pool[i]);
      if (m.present && m.size == m.gsize) hot_vpn.push_back(i);
    end
    // Warm a set of pages, then hit them continuously
    repeat (3000) @(posedge clk);
    $display("[%0d] sweep: six PCID flushes under saturating lookups", cycle);
    p_credit = 100;
    s0_lookups = 0;
    start = cycle;
    for (int i = 0; i < 6; i++) begin
      bit [INVD_W-1:0] d = '0;
      d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_PCID;
      d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[(i%2==0)?2 : 4];
      d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[(i%2==0)?2 : 4];
      while (inv_state != 0 || old_fill) @(posedge clk);
      bc_list.delete();
      bc_list.push_back(d);
      start_batch();
      @(posedge clk);
    end
    while (cycle - start < 1500) @(posedge clk);
    $display("[%0d] sweep: lookups took %0d of %0d S0 slots", cycle, s0_lookups, cycle - start);
    $display("PERF l2slice_sweep_lookup_share %0d%%", s0_lookups * 100 / (cycle - start));
    $display(
        "[%0d] sweep: %0d filters installed, %0d swept to the end, %0d retired, longest %0d cycles",
        cycle, filter_installs, sweeps_done, filter_ends - sweeps_done, filter_max);
    if (filter_installs < 4) fail("fewer than four filters installed");
    if (filter_ends != filter_installs) fail("a filter never retired");
    if (filter_max > 1024) fail($sformatf("a filter stayed %0d cycles", filter_max));
    hot_vpn.delete();
    p_credit = 67;
    fixed_ctx = -1;
    inv_on = 1;
    p_req = 60;
  endtask

  // Flip bits of valid entries with traffic stopped, then let the scrub find them
  task automatic test_parity();
    int flips = 0;
    int ras_start;
    int total_start;
    bit [7:0] used[int];
    bit sets_hit[int];
    repeat (4000) @(posedge clk);
    traffic_on = 0;
    inv_on = 0;
    drain(5000);
    repeat (10) @(posedge clk);
    ras_start = n_ras;
    total_start = ras_total;

    // Corrupt several entries of one set, so that one read finds them all
    for (int s = 0; s < 128 && flips == 0; s++) begin
      int ways[$];
      for (int w = 0; w < 8; w++) if (entry_valid(w, s)) ways.push_back(w);
      if (ways.size() >= 3) begin
        for (int k = 0; k < 3; k++) begin
          used[ways[k]*128+s] = 1;
          flip_ram(ways[k], s, $urandom % 150);
          flips++;
        end
        sets_hit[s] = 1;
        $display("[%0d] parity: three entries of set %0d corrupted", cycle, s);
      end
    end
    if (flips == 0) fail("no set with three valid entries");

    for (int i = 0; i < 2000 && flips < 15; i++) begin
      int w = $urandom % 8;
      int s = $urandom % 128;
      if (entry_valid(w, s) && !used.exists(w * 128 + s)) begin
        used[w*128+s] = 1;
        sets_hit[s]   = 1;
        if (flips % 4 == 3) begin
          dut.l2_valid_b_q[w][s] = 1'b0;
        end else begin
          flip_ram(w, s, $urandom % 150);
        end
        flips++;
      end
    end
    $display("[%0d] parity: %0d entries corrupted, waiting for the scrub", cycle, flips);
    repeat (128 * 32 + 200) @(posedge clk);
    $display("[%0d] parity: %0d events raised", cycle, n_ras - ras_start);
    if (flips == 0) fail("no valid entry to corrupt");
    // One event per set read that finds corrupt entries, counting each entry
    if (n_ras - ras_start != sets_hit.num())
      fail($sformatf("expected %0d parity events, saw %0d", sets_hit.num(), n_ras - ras_start));
    $display("[%0d] parity: %0d corrupt entries counted", cycle, ras_total - total_start);
    if (ras_total - total_start != flips)
      fail($sformatf("expected a count of %0d corrupt entries, saw %0d", flips,
                     ras_total - total_start));
    traffic_on = 1;
    inv_on = 1;
    repeat (3000) @(posedge clk);

    // Corrupt translations while lookups hit them, with the scrub off
    $display("[%0d] parity: corrupting page numbers under hitting lookups", cycle);
    csr_scrub_en <= 1'b0;
    inv_on = 0;
    fixed_ctx = 2;
    for (int i = 0; i < NUM_VPN; i++) begin
      map_t m = map_of(2, vpn_pool[i]);
      if (m.present && m.size == m.gsize) hot_vpn.push_back(i);
    end
    ras_start = n_ras;
    total_start = ras_total;
    flips = 0;
    repeat (1000) @(posedge clk);
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (i % 25 == 0) begin
        for (int k = 0; k < 200; k++) begin
          int w = $urandom % 8;
          int s = $urandom % 128;
          // Flip each entry once, because two flips in one word are not detectable
          if (entry_valid(w, s) && !used.exists(1024 + w * 128 + s)) begin
            used[1024+w*128+s] = 1;
            // Page number bits, so that a missed check returns a wrong address
            flip_ram(w, s, 103 + $urandom % 36);
            flips++;
            break;
          end
        end
      end
    end
    repeat (100) @(posedge clk);
    $display("[%0d] parity: %0d page numbers corrupted, %0d events raised", cycle, flips,
             n_ras - ras_start);
    if (n_ras - ras_start == 0) fail("no parity event from corrupted entries in use");

    // No entry is counted twice
    if (ras_total - total_start > flips)
      fail($sformatf("%0d corrupt entries counted for %0d flipped", ras_total - total_start, flips));
    hot_vpn.delete();
    fixed_ctx = -1;
    csr_scrub_en <= 1'b1;
  endtask

  // Find the 4 KiB way holding a page of context c, or -1
  function automatic int way_of(int c, bit [35:0] vpn);
    for (int w = 0; w < 6; w++) begin
      bit [149:0] e = ram_word(w, int'(vpn[6:0]));
      if (entry_valid(
              w, int'(vpn[6:0])
          ) && e[102:67] == vpn && e[29:18] == ctx_tagid[c] && e[17:2] == ctx_vmid[c] &&
              e[1:0] == ctx_mode[c])
        return w;
    end
    return -1;
  endfunction

  // Wait until the sweep pointer reaches a set, or give up
  task automatic wait_sweep_set(int set);
    for (int i = 0; i < 2000 && int'(dut.inv_sweep_set) != set; i++) @(posedge clk);
    if (int'(dut.inv_sweep_set) != set) fail($sformatf("sweep pointer never reached set %0d", set));
  endtask

  // One corrupt entry read by several lookups, the scrub and a sweep, before
  // and after its clear, must be counted exactly once
  task automatic test_count();
    string how[4] = '{"lookups", "scrub and lookups", "sweep and lookups", "valid pair and scrub"};
    int c, vi, other;
    bit [35:0] v;
    int set;
    p_error = 0;
    csr_scrub_en <= 1'b0;
    if (!find_key(2, c, vi)) begin
      fail("no 4 KiB guest page in the pool");
      return;
    end
    v = vpn_pool[vi];
    set = int'(v[6:0]);
    other = (ctx_vmid[c] == ctx_vmid[4]) ? 0 : 4;

    for (int round = 0; round < 12; round++) begin
      int kind = round % 4;
      int offset = round / 4;
      int way;
      int ras_start;
      int total_start;
      bit [PA_W-1:0] a;

      // Load the page and check that it hits
      push_req(1, 0, c, v, ACC_LOAD, 0);
      drain(3000);
      push_req(1, 0, c, v, ACC_LOAD, 0);
      drain(3000);
      way = way_of(c, v);
      if (way < 0 || dir_serial[1][0] != 0) begin
        fail($sformatf("round %0d: page %h not resident before the flip", round, v));
        continue;
      end
      repeat (5) @(posedge clk);
      ras_start   = n_ras;
      total_start = ras_total;

      // Corrupt the entry
      if (kind == 3) dut.l2_valid_b_q[way][set] = 1'b0;
      else flip_ram(way, set, $urandom % 150);

      // Read it from several sides at once
      case (kind)
        0: ;
        2: begin
          bit [INVD_W-1:0] d = '0;
          d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_PCID;
          d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[other];
          d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[other];
          bc_list.delete();
          bc_list.push_back(d);
          start_batch();
          repeat (3) @(posedge clk);
          wait_sweep_set((set + 126 - offset) % 128);
        end
        default: begin
          csr_scrub_interval <= 16'd1;
          csr_scrub_en <= 1'b1;
          repeat (3) @(posedge clk);
          wait_sweep_set((set + 126 - offset) % 128);
        end
      endcase
      // A single lookup leaves the pipeline idle until the refetch
      for (int k = 0; k < ((kind == 0) ? 1 << offset : 4); k++)
        push_req(2 * k + 1, 1, c, v, ACC_LOAD, 0);
      drain(3000);
      repeat (300) @(posedge clk);
      csr_scrub_en <= 1'b0;

      // Wait past the refetch, which writes the same set with the pipeline idle
      repeat (50) @(posedge clk);
      $display("[%0d] count: round %0d, %s, way %0d of set %0d, %0d events counting %0d", cycle,
               round, how[kind], way, set, n_ras - ras_start, ras_total - total_start);
      if (n_ras - ras_start != 1 || ras_total - total_start != 1)
        fail($sformatf("round %0d: one corrupt entry gave %0d events counting %0d", round,
                       n_ras - ras_start, ras_total - total_start));
      else begin
        a = ras_event_q[$][RASE_ADDR_LSB+:PA_W];
        if (int'(a[6:0]) != set || int'(a[9:7]) != way)
          fail($sformatf("round %0d: event names set %0d way %0d", round, a[6:0], a[9:7]));
      end

      // The refetched entry must stay
      push_req(1, 0, c, v, ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[1][0] != 0) fail($sformatf("round %0d: refetched page missed", round));
    end
  endtask

  // Scrub pace and the way named by each parity event
  task automatic scrub_pass(int interval);
    int lowest[128];
    int broken[128];
    int start;
    int first;
    int seen  [int];
    csr_scrub_en <= 1'b0;
    repeat (20) @(posedge clk);
    csr_scrub_interval <= 16'(interval);

    // Break one, two or three valid pairs in every set
    for (int s = 0; s < 128; s++) begin
      int w1 = $urandom % 8;
      int w2 = (w1 + 1 + $urandom % 7) % 8;
      int w3 = $urandom % 8;
      dut.l2_valid_b_q[w1][s] = ~dut.l2_valid_b_q[w1][s];
      lowest[s] = w1;
      broken[s] = 1;
      if (s % 3 == 0) begin
        dut.l2_valid_b_q[w2][s] = ~dut.l2_valid_b_q[w2][s];
        if (w2 < lowest[s]) lowest[s] = w2;
        broken[s] = 2;
        if (s % 2 == 0 && w3 != w1 && w3 != w2) begin
          dut.l2_valid_b_q[w3][s] = ~dut.l2_valid_b_q[w3][s];
          if (w3 < lowest[s]) lowest[s] = w3;
          broken[s] = 3;
        end
      end
    end
    ras_cycle_q.delete();
    ras_event_q.delete();
    ras_count_q.delete();
    @(posedge clk);
    csr_scrub_en <= 1'b1;
    start = cycle;
    $display("[%0d] scrub: every set corrupted, interval %0d", cycle, interval);
    repeat (128 * interval + 50) @(posedge clk);
    $display("[%0d] scrub: %0d events in %0d cycles", cycle, ras_event_q.size(), cycle - start);

    // Check one event per set, in set order, one interval apart
    if (ras_event_q.size() != 128)
      fail($sformatf("expected 128 scrub events, saw %0d", ras_event_q.size()));
    foreach (ras_event_q[i]) begin
      bit [PA_W-1:0] a = ras_event_q[i][RASE_ADDR_LSB+:PA_W];
      int s = int'(a[6:0]);
      if (ras_event_q[i][RASE_CORE_LSB+:CORE_W] != 0) fail("scrub event names a core");
      if (a[PA_W-1:18] != 0 || a[17:10] != 8'(TB_SLICE))
        fail($sformatf("scrub event address %h has a wrong slice", a));
      if (ras_count_q[i] != broken[s])
        fail($sformatf("set %0d event counts %0d corrupt entries, %0d were broken", s,
                       ras_count_q[i], broken[s]));
      if (seen.exists(s)) fail($sformatf("set %0d reported twice", s));
      seen[s] = 1;
      if (int'(a[9:7]) != lowest[s])
        fail($sformatf("set %0d event names way %0d, first corrupt way is %0d", s, a[9:7], lowest[s]
             ));
      if (i > 0) begin
        bit [PA_W-1:0] b = ras_event_q[i-1][RASE_ADDR_LSB+:PA_W];
        if (a[6:0] != b[6:0] + 7'd1) fail($sformatf("scrub went from set %0d to %0d", b[6:0], s));
        if (ras_cycle_q[i] - ras_cycle_q[i-1] != interval)
          fail($sformatf(
               "scrub reads of sets %0d and %0d were %0d cycles apart",
               b[6:0],
               s,
               ras_cycle_q[i] - ras_cycle_q[i-1]
               ));
      end
    end
    first = (ras_cycle_q.size() > 0) ? ras_cycle_q[0] - start : -1;
    $display("[%0d] scrub: first event %0d cycles after enable", cycle, first);
    if (first < 0 || first > interval + 8)
      fail($sformatf("first scrub event %0d cycles after enable", first));
  endtask

  task automatic test_scrub();
    repeat (50) @(posedge clk);
    scrub_pass(24);
    scrub_pass(9);
    scrub_pass(2);
  endtask

  // A fill into a full set must keep the most recently used page
  task automatic test_replace();
    int c = 0;
    int set = 37;
    bit [35:0] page[$];
    p_error = 0;

    // Collect host pages of one set that can be loaded
    for (int k = 1; k < 4000 && page.size() < 12; k++) begin
      bit [35:0] v = (36'(k) << 7) | 36'(set);
      map_t m = map_of(c, v);
      if (m.present && m.size == SIZE_4K && m.gsize == SIZE_4K) page.push_back(v);
    end
    if (page.size() < 12) begin
      fail("too few 4 KiB pages in one set");
      return;
    end

    // Fill the six 4 KiB ways
    for (int i = 0; i < 6; i++) begin
      push_req(1, 0, c, page[i], ACC_LOAD, 0);
      drain(3000);
      if (!dir_done[1][0] || dir_serial[1][0] == 0) fail($sformatf("page %0d did not walk", i));
    end
    for (int i = 0; i < 6; i++) begin
      push_req(1, 0, c, page[i], ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[1][0] != 0) fail($sformatf("page %0d evicted while a way was free", i));
    end
    $display("[%0d] replace: six ways of set %0d filled", cycle, set);

    // Touch one page, fill a new one, and look for both
    for (int r = 0; r < 6; r++) begin
      int pick = -1;
      bit [35:0] recent;
      bit [35:0] fresh = page[6+r];
      int resident = 0;

      // Pick a resident page, a different one each round
      for (int k = 0; k < 6 + r && pick < 0; k++) begin
        if (copies_of(c, page[(r+k)%(6+r)]) == 1) pick = (r + k) % (6 + r);
      end
      if (pick < 0) begin
        fail("no resident page left");
        return;
      end
      recent = page[pick];
      push_req(1, 0, c, recent, ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[1][0] != 0) fail($sformatf("resident page %0d missed", pick));
      push_req(1, 0, c, fresh, ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[1][0] == 0) fail($sformatf("new page %0d hit before its fill", 6 + r));
      repeat (10) @(posedge clk);
      if (copies_of(c, recent) != 1) fail($sformatf("most recently used page %0d evicted", pick));
      if (copies_of(c, fresh) != 1) fail($sformatf("new page %0d not filled", 6 + r));
      for (int i = 0; i < 6 + r + 1; i++) resident += copies_of(c, page[i]);
      $display("[%0d] replace: round %0d kept page %0d, %0d pages resident", cycle, r, pick,
               resident);
      if (resident != 6) fail($sformatf("%0d pages resident in six ways", resident));

      // Look the recent page up again
      push_req(1, 0, c, recent, ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[1][0] != 0) fail($sformatf("page %0d missed after the fill", pick));
    end
  endtask

  // Pick a fresh 4 KiB guest page of context 2 that a load passes, and for a
  // store test one that is writable and clean
  function automatic bit [35:0] window_page(bit need_clean);
    for (int i = 0; i < 100000; i++) begin
      bit [35:0] v = {$urandom, $urandom} & 36'hfffffffff;
      map_t m = map_of(2, v);
      if (!m.present || m.size != SIZE_4K || m.gsize != SIZE_4K || m.is_global) continue;
      if (need_clean && (!m.perm[PERM_W_BIT] || m.dirty)) continue;
      return v;
    end
    return '0;
  endfunction

  // Broadcast a guest by-VA invalidation of another context, which takes S0
  // slots and holds a fill back without covering the page
  task automatic broadcast_other(bit [35:0] v);
    bit [INVD_W-1:0] d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_VA;
    d[INVD_PAGE_LSB+:PN_W] = v ^ 36'h1;
    d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[4];
    d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[4];
    bc_list.delete();
    bc_list.push_back(d);
    start_batch();
  endtask

  // Watch the result, fill and second miss of a page, and hold its walks
  task automatic arm_window(bit [35:0] v);
    win_vpn = v;
    win_result = -1;
    win_fill = -1;
    win_s3 = -1;
    win_refused = 0;
    win_on = 1;
    walk_release = cycle + 1000;
  endtask

  // Let the walks finish and stop watching
  task automatic close_window();
    drain(3000);
    win_on = 0;
    walk_release = 0;
  endtask

  // A second miss for a page offered in every cycle around its first walk
  // result and fill. A load must join the first walk's answer, or, when a
  // broadcast has made the held answer older than the slice epoch or arrives
  // in that cycle, park and hit the written entry. A store that the load's
  // clean entry fails walks on its own. The page must never sit in two ways.
  task automatic test_window();
    int answer_bound;
    int seen_before[3];
    int seen_after[3];
    bit seen_fill[3][int];
    int fill_gap = 100;
    int held_gap = 0;
    int held_joins = 0;
    int refused = 0;
    p_error = 0;
    p_ready = 100;
    walk_lat_min = 1;
    walk_lat_max = 1;
    // Kind 0 is a second load, kind 1 a store, kind 2 a load while a
    // broadcast of another context holds the fill back
    for (int kind = 0; kind < 3; kind++) begin
      bit [1:0] acc2 = (kind == 1) ? ACC_STORE : ACC_LOAD;
      seen_before[kind] = 0;
      seen_after[kind]  = 0;
      for (int offset = -10; offset <= 12; offset++) begin
        bit [35:0] v = window_page(kind == 1);
        int walks;
        int first_serial;
        int release_at;
        int send_at;
        int bc_at;
        if (v == 0) begin
          fail("no fresh 4 KiB page found");
          return;
        end

        // Hold the first walk, then release it and offer the second miss
        arm_window(v);
        walks = n_walks;
        first_serial = walk_serial;
        push_req(1, 2, 2, v, ACC_LOAD, 0);
        while (n_walks == walks) @(posedge clk);
        repeat (4) @(posedge clk);
        release_at = cycle + 12;
        walk_release = release_at;
        bc_at = (kind == 2) ? release_at + (offset + 10) % 4 : -1;
        send_at = release_at + offset - 1;
        while (cycle <= send_at || cycle <= bc_at) begin
          if (cycle == bc_at) broadcast_other(v);
          if (cycle == send_at) push_req(3, 3, 2, v, acc2, 0);
          @(posedge clk);
        end
        close_window();

        $display(
            "[%0d] window %s offset %0d: second miss in S3 %0d cycles after the result, %0d after the fill, %0d walks, serials %0d and %0d",
            cycle, (kind == 1) ? "store" : (kind == 2) ? "held load" : "load", offset,
            win_s3 - win_result,
            win_s3 - win_fill, n_walks - walks, dir_serial[1][2], dir_serial[3][3]);
        if (win_result < 0 || win_fill < 0 || win_s3 < 0) begin
          fail("window probes missed the result, the fill or the second miss");
          continue;
        end
        if (kind < 2 && win_fill - win_result < fill_gap) fill_gap = win_fill - win_result;
        if (kind == 2 && win_fill - win_result > held_gap) held_gap = win_fill - win_result;
        if (kind == 2 && win_fill - win_result > 2 && win_s3 > win_result &&
            win_s3 <= win_fill + 2 && !win_refused)
          held_joins++;
        if (win_refused) refused++;
        if (win_s3 <= win_result) seen_before[kind]++;
        else if (win_s3 >= win_fill + 4) seen_after[kind]++;
        else seen_fill[kind][win_s3-win_fill] = 1;

        // Both answered with the table, no second walk for a load
        if (!dir_done[1][2] || dir_status[1][2] != STATUS_OK) fail("first miss not answered");
        if (!dir_done[3][3] || dir_status[3][3] != STATUS_OK) fail("second miss not answered");
        if (dir_serial[1][2] != first_serial) fail("first miss not answered by its walk");
        // A load refused because of the broadcast parks until the fill
        if (kind == 0 && win_refused) fail("window join refused with no broadcast");
        if (kind != 1) begin
          if (n_walks - walks != 1)
            fail($sformatf("second load miss started a walk (%0d walks)", n_walks - walks));
          if (dir_serial[3][3] != 0 && dir_serial[3][3] != first_serial)
            fail("second load miss answered by another walk");
        end else if (n_walks - walks > 2) begin
          fail($sformatf("%0d walks for one load and one store", n_walks - walks));
        end
        if (copies_of(2, v) > 1) fail($sformatf("page %h held in %0d ways", v, copies_of(2, v)));
      end
    end

    // Every S3 cycle of the window must have been reached for both kinds
    for (int kind = 0; kind < 2; kind++) begin
      if (seen_before[kind] == 0) fail("no second miss before the walk result");
      if (seen_after[kind] == 0) fail("no second miss after the fill window");
      for (int d = 1 - fill_gap; d <= 2; d++)
      if (!seen_fill[kind].exists(d))
        fail($sformatf("no second miss in S3 %0d cycles from the fill", d));
    end

    // Bound of the specification with the walk time of this run
    answer_bound = answer_bound_of_run();
    // A broadcast that holds the fill back also moves the epoch, so the
    // misses in the held part of the window must be refused, not joined
    if (refused == 0) fail("no second miss met a window closed to joins by the broadcast");
    $display("PERF l2slice_window_fill_cycles_after_result %0d", fill_gap);
    $display(
        "PERF l2slice_window_held_fill_cycles_after_result %0d (%0d joins while held, %0d refused)",
        held_gap, held_joins, refused);
    $display("PERF l2slice_window_max_answer_cycles %0d (bound %0d)", max_answer, answer_bound);
    if (max_answer > answer_bound) fail("a miss was answered past the bound");
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask

  // Compute the terms of the Answer time section of the specification, with
  // the longest walk of this run as W. The bench drives the slice input and
  // the return credits itself, so it counts as a one-slice build and no miss
  // of A waits at a crossbar.

  // Forward time F
  function automatic int forward_bound();
    int F = NUM_WAITERS * (NUM_SLICES + 4);
    return F;
  endfunction

  // MSHR life M
  function automatic int mshr_life_bound();
    int K = 6;
    int W = max_walk;
    int F = forward_bound();
    int M = K * (W + F + 3) + 3 * NUM_MSHRS + 3;
    return M;
  endfunction

  // Answer bound T_L2 of one request
  function automatic int answer_bound_of_run();
    int A = SLICE_INQ_DEPTH + 3 + NUM_REPLAYS;
    int G = (A + 1 + NUM_MSHRS - 1) / NUM_MSHRS;
    int C = (A + 1) * (NUM_SLICES + 12) + 12;
    int T_L2 = (G + 1) * mshr_life_bound() + C;
    return T_L2;
  endfunction

  // Park wait bound
  function automatic int park_bound_of_run();
    return mshr_life_bound() + forward_bound() + NUM_REPLAYS * (NUM_SLICES + 12);
  endfunction

  // A broadcast that covers a page lands between the walk result and a fill
  // held back by six fills ahead of it. A second miss is offered in every
  // cycle around the window. No miss may join the old record, each request
  // may be answered with it at most once, and the page must never sit in
  // two ways.
  task automatic test_window_inv();
    int ahead_ctx = 0;
    bit [35:0] resident = '0;
    p_error = 0;
    p_ready = 100;
    walk_lat_min = 1;
    walk_lat_max = 1;
    for (int bc_delay = 1; bc_delay <= 3; bc_delay++) begin
      for (int offset = -8; offset <= 16; offset++) begin
        bit [35:0] v = window_page(0);
        bit [35:0] other[6];
        bit [INVD_W-1:0] d = '0;
        int walks;
        int release_at;
        int result_at;
        int send_at;
        int bc_at;
        if (v == 0) begin
          fail("no fresh 4 KiB page found");
          return;
        end

        // Queue six walks of other pages, then the walk of the page
        for (int i = 0; i < 6; i++) begin
          other[i] = '0;
          for (int k = 0; k < 100000 && other[i] == 0; k++) begin
            bit [35:0] u = {$urandom, $urandom} & 36'hfffffffff;
            map_t m = map_of(ahead_ctx, u);
            if (m.present && m.size == SIZE_4K && m.gsize == SIZE_4K &&
                perm_ok(m.perm, 1, ACC_LOAD, 0, 0))
              other[i] = u;
          end
        end
        arm_window(v);
        walks = n_walks;
        for (int i = 0; i < 6; i++) push_req(5 + 2 * i, 0, ahead_ctx, other[i], ACC_LOAD, 0);
        push_req(1, 2, 2, v, ACC_LOAD, 0);
        while (n_walks - walks < 7) @(posedge clk);
        repeat (4) @(posedge clk);

        // Release the walks, answered one a cycle, the page's last
        release_at = cycle + 4;
        walk_release = release_at;
        result_at = release_at + 6;
        bc_at = result_at + bc_delay;
        send_at = result_at + offset;
        d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_VA;
        d[INVD_PAGE_LSB+:PN_W] = v;
        d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[2];
        d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[2];
        while (cycle <= send_at || cycle <= bc_at) begin
          if (cycle == bc_at) begin
            bc_list.delete();
            bc_list.push_back(d);
            start_batch();
          end
          if (cycle == send_at) push_req(3, 3, 2, v, ACC_LOAD, 0);
          @(posedge clk);
        end
        close_window();

        $display(
            "[%0d] window_inv broadcast +%0d offset %0d: second miss in S3 %0d cycles after the result, fill at %0d, %0d walks, stale answers %0d and %0d",
            cycle, bc_delay, offset, win_s3 - win_result, win_fill - win_result, n_walks - walks,
            dir_drops[1][2], dir_drops[3][3]);

        // Both answered, with one stale answer at most. The broadcast edits
        // the tables, so a fault is a valid answer.
        if (!dir_done[1][2]) fail("first miss not answered");
        if (!dir_done[3][3]) fail("second miss not answered");
        if (dir_drops[1][2] > 1)
          fail($sformatf("first miss answered %0d times with the old record", dir_drops[1][2]));
        if (dir_drops[3][3] > 1)
          fail($sformatf("second miss answered %0d times with the old record", dir_drops[3][3]));
        if (copies_of(2, v) > 1) fail($sformatf("page %h held in %0d ways", v, copies_of(2, v)));
        if (copies_of(ahead_ctx, other[5]) == 1) resident = other[5];
      end
    end

    // Look up a resident page with nothing else in flight
    if (resident == 0) fail("no page of the fills ahead stayed resident");
    else begin
      push_req(5, 0, ahead_ctx, resident, ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[5][0] != 0) fail("resident page missed");
    end

    // The second miss must have met the open window after the broadcast
    $display("PERF l2slice_window_inv_old_window_lookups %0d", stale_window_s3);
    if (stale_window_s3 == 0) fail("no second miss reached S3 in a window holding an old record");
    $display("PERF l2slice_window_inv_max_answer_cycles %0d (bound %0d)", max_answer,
             answer_bound_of_run());
    if (max_answer > answer_bound_of_run()) fail("a miss was answered past the bound");
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask

  // Victim way of a full set, as the tree points
  function automatic int lru_way(int set);
    bit [6:0] t = dut.l2_plru_q[set];
    if (t[0]) return t[5] ? 5 : 4;
    if (t[1]) return t[4] ? 3 : 2;
    return t[3] ? 1 : 0;
  endfunction

  // A store to a read-only page of a full set fails its permission check in
  // S2 and clears its way, while a fill of another page picks that way as
  // its victim. The store is offered in every cycle around the fill, and the
  // fill must survive.
  task automatic test_fill_clear();
    int c = 0;
    int hazard[2] = '{0, 0};
    p_error = 0;
    p_ready = 100;
    walk_lat_min = 1;
    walk_lat_max = 1;
    for (int offset = -8; offset <= 8; offset++) begin
      int set = 20 + offset + 8;
      bit [35:0] page[$];
      bit [35:0] fresh = '0;
      bit [35:0] victim;
      int victim_way;
      int release_at;
      int send_at;

      // Pick six read-only pages of the set and one more to fill
      for (int k = 1; k < 20000 && (page.size() < 6 || fresh == 0); k++) begin
        bit [35:0] v = (36'(k) << 7) | 36'(set);
        map_t m = map_of(c, v);
        if (!m.present || m.size != SIZE_4K || m.gsize != SIZE_4K) continue;
        if (!perm_ok(m.perm, m.dirty, ACC_LOAD, 0, 1)) continue;
        if (page.size() < 6 && !m.perm[PERM_W_BIT]) page.push_back(v);
        else if (fresh == 0) fresh = v;
      end
      if (page.size() < 6 || fresh == 0) begin
        fail($sformatf("too few pages in set %0d", set));
        return;
      end

      // Fill the six 4 KiB ways and find the next victim
      for (int i = 0; i < 6; i++) begin
        push_req(1, 0, c, page[i], ACC_LOAD, 0);
        drain(3000);
      end
      victim_way = lru_way(set);
      victim = '0;
      for (int i = 0; i < 6; i++) if (way_of(c, page[i]) == victim_way) victim = page[i];
      if (victim == 0) begin
        fail($sformatf("set %0d not full after six fills", set));
        continue;
      end

      // Hold the fresh page's walk, then release it and send the store
      fc_vpn = fresh;
      fc_fill = -1;
      fc_fill_way = -1;
      fc_s2 = -1;
      fc_on = 1;
      walk_release = cycle + 1000;
      push_req(1, 0, c, fresh, ACC_LOAD, 0);
      begin
        int walks = n_walks;
        while (n_walks == walks) @(posedge clk);
      end
      repeat (4) @(posedge clk);
      release_at = cycle + 8;
      walk_release = release_at;
      send_at = release_at + offset;
      while (cycle <= send_at) begin
        if (cycle == send_at) push_req(3, 1, c, victim, ACC_STORE, 0);
        @(posedge clk);
      end
      drain(3000);
      fc_on = 0;
      walk_release = 0;
      repeat (4) @(posedge clk);

      $display(
          "[%0d] fill_clear offset %0d set %0d: fill into way %0d (victim way %0d), store in S2 %0d cycles after the fill, fresh page in %0d ways",
          cycle, offset, set, fc_fill_way, victim_way, fc_s2 - fc_fill, copies_of(c, fresh));
      if (fc_fill < 0 || fc_s2 < 0) begin
        fail("fill-clear probes missed the fill or the store");
        continue;
      end
      if (fc_fill_way == victim_way && fc_s2 - fc_fill >= 0 && fc_s2 - fc_fill <= 1)
        hazard[fc_s2-fc_fill]++;
      if (dir_status[3][1] == STATUS_OK) fail("store to a read-only page answered OK");
      if (copies_of(c, fresh) != 1)
        fail($sformatf("fresh page held in %0d ways after its fill", copies_of(c, fresh)));
    end

    // The store must have reached S2 in the fill cycle and the one after
    $display("PERF l2slice_fill_clear_hazard_cases %0d in the fill cycle, %0d one cycle after",
             hazard[0], hazard[1]);
    if (hazard[0] == 0 || hazard[1] == 0) fail("store never met the fill in S2 as intended");
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask

  // RAM read of one set in one way, as its port shows it in S0
  function automatic bit way_read(int way, int set);
    case (way)
      0: return dut.g_way[0].u_ram.ce && !dut.g_way[0].u_ram.we && int'(dut.g_way[0].u_ram.addr) == set;
      1: return dut.g_way[1].u_ram.ce && !dut.g_way[1].u_ram.we && int'(dut.g_way[1].u_ram.addr) == set;
      2: return dut.g_way[2].u_ram.ce && !dut.g_way[2].u_ram.we && int'(dut.g_way[2].u_ram.addr) == set;
      3: return dut.g_way[3].u_ram.ce && !dut.g_way[3].u_ram.we && int'(dut.g_way[3].u_ram.addr) == set;
      4: return dut.g_way[4].u_ram.ce && !dut.g_way[4].u_ram.we && int'(dut.g_way[4].u_ram.addr) == set;
      default: return dut.g_way[5].u_ram.ce && !dut.g_way[5].u_ram.we && int'(dut.g_way[5].u_ram.addr) == set;
    endcase
  endfunction

  // Valid 4 KiB entry of a page of context c in one way
  function automatic bit holds_page(int way, int set, int c, bit [35:0] vpn);
    bit [149:0] e = ram_word(way, set);
    return entry_valid(way, set) && e[102:67] == vpn && e[29:18] == ctx_tagid[c] &&
        e[17:2] == ctx_vmid[c] && e[1:0] == ctx_mode[c];
  endfunction

  // Count the valid 4 KiB ways of a set that fail parity, belong to no
  // context or differ from the current table
  function automatic int bad_entries(int set);
    int n = 0;
    for (int w = 0; w < 6; w++) begin
      bit [149:0] e = ram_word(w, set);
      int c = -1;
      map_t m;
      if (!entry_valid(w, set)) continue;
      for (int k = 0; k < NUM_CTX && c < 0; k++)
      if (e[1:0] == ctx_mode[k] && e[17:2] == ctx_vmid[k] && e[29:18] == ctx_tagid[k] &&
          e[65:30] == ctx_root[k])
        c = k;
      if (c >= 0) m = map_of(c, e[102:67]);
      if (^e || c < 0 || !m.present || m.size != SIZE_4K || m.ppn != e[138:103] ||
          m.perm != e[142:139]) begin
        $display("[%0d] set %0d way %0d holds a stale or corrupt entry (vpn %h ppn %h, context %0d)",
                 cycle, set, w, e[102:67], e[138:103], c);
        n++;
      end
    end
    return n;
  endfunction

  // Broadcast one host descriptor of context c: an ASID flush, which takes a
  // filter, or a by-VA invalidation, which is queued as a probe
  task automatic broadcast_host(int c, bit [3:0] ty, bit [35:0] v);
    bit [INVD_W-1:0] d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = ty;
    d[INVD_PAGE_LSB+:PN_W] = v;
    d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[c];
    if (old_fill) fail("batch started while old_fill is high");
    bc_list.delete();
    bc_list.push_back(d);
    start_batch();
  endtask

  // Wait until every filter has retired
  task automatic wait_filters_idle();
    int start = cycle;
    while (|dut.u_inv.inv_active && cycle - start < 3000) @(posedge clk);
    if (|dut.u_inv.inv_active) fail("filter still active after 3000 cycles");
  endtask

  // An S2 clear of a full set meets a fill of another page that takes the
  // way the clear is aimed at. Kind 0 is a load hidden by an ASID filter, 1 a
  // load that finds its entry corrupt, 2 a by-VA probe of the entry and 3
  // the filter sweep. The clear is offered at 17 offsets around the fill.
  // The six pages of the set belong to host process 2 and the fill to
  // host process 1, which no descriptor covers, so the fill must be written.
  task automatic test_clear_fill(int kind);
    string kind_name[4] = '{"hidden hit", "corrupt entry", "probe", "sweep"};
    int owner = 1;
    int c = 0;
    int base_set[4] = '{70, 20, 20, 40};
    int hazard[2] = '{0, 0};
    int hazard_way[6] = '{0, 0, 0, 0, 0, 0};
    p_error = 0;
    p_ready = 100;
    walk_lat_min = 1;
    walk_lat_max = 1;
    csr_scrub_en <= 1'b0;
    $display("[%0d] clear_fill: %s clears against a fill", cycle, kind_name[kind]);

    // Sweep the offsets three times, each in its own sets, and move the
    // victim by two ways each time so that every way meets the fill
    for (int round = 0; round < 51; round++) begin
      int pass = round / 17;
      int offset = round % 17 - 8;
      int set = base_set[kind] + round;
      bit [35:0] page[$];
      bit [35:0] fresh = '0;
      bit [35:0] victim;
      int victim_way;
      int target;
      int touch[$];
      int anchor;
      int release_at;
      int send_at;
      int delta;
      int walks;
      int ras_start;
      int total_start;
      int bad;
      bit [149:0] old_word;
      string found;
      map_t m;

      // Pick six pages of the owner in the set and one page of the filler
      for (int k = 1; k < 20000 && (page.size() < 6 || fresh == 0); k++) begin
        bit [35:0] v = (36'(k) << 7) | 36'(set);
        if (page.size() < 6) begin
          m = map_of(owner, v);
          if (m.present && m.size == SIZE_4K && m.gsize == SIZE_4K && !m.is_global)
            page.push_back(v);
        end else begin
          m = map_of(c, v);
          if (m.present && m.size == SIZE_4K && m.gsize == SIZE_4K && !m.is_global) fresh = v;
        end
      end
      if (page.size() < 6 || fresh == 0) begin
        fail($sformatf("too few pages in set %0d", set));
        return;
      end

      // Fill the six 4 KiB ways
      foreach (page[i]) begin
        push_req(1, 0, owner, page[i], ACC_LOAD, 0);
        drain(3000);
      end

      // Touch the other ways, nearest in the tree first, so that the round's
      // way becomes the victim
      target = (offset + 8 + 2 * pass) % 6;
      touch.delete();
      touch.push_back(target ^ 1);
      if (target < 4) begin
        touch.push_back((target < 2) ? 2 : 0);
        touch.push_back((target < 2) ? 3 : 1);
        touch.push_back(4);
        touch.push_back(5);
      end else begin
        for (int w = 0; w < 4; w++) touch.push_back(w);
      end
      foreach (touch[j])
      foreach (page[i])
      if (way_of(owner, page[i]) == touch[j]) begin
        push_req(1, 0, owner, page[i], ACC_LOAD, 0);
        drain(3000);
      end

      // Find the victim
      victim_way = lru_way(set);
      if (victim_way != target)
        $display("[%0d] clear_fill: set %0d points at way %0d, not way %0d", cycle, set,
                 victim_way, target);
      victim = '0;
      foreach (page[i]) if (way_of(owner, page[i]) == victim_way) victim = page[i];
      if (victim == 0) begin
        fail($sformatf("set %0d not full after six fills", set));
        continue;
      end
      ras_start = n_ras;
      total_start = ras_total;

      // Hold the fresh page's walk and watch the next read of the set
      fc_vpn = fresh;
      fc_fill = -1;
      fc_fill_way = -1;
      fc_s2 = -1;
      fc_on = 1;
      walk_release = cycle + 1000;
      walks = n_walks;
      push_req(1, 0, c, fresh, ACC_LOAD, 0);
      while (n_walks == walks) @(posedge clk);
      repeat (4) @(posedge clk);
      cf_set = set;
      cf_way = victim_way;
      cf_ctx = owner;
      cf_victim = victim;
      cf_read = -1;
      cf_found = 0;
      cf_on = 1;

      // Prepare the clear. The hidden load must read the set well before the
      // sweep does, so it is released while the sweep is 60 sets short of it,
      // which is why its sets start at 70. The sweep case is released 10 sets
      // short, which puts the sweep's read of the set next to the fill at
      // offsets 0 and 1.
      case (kind)
        0: begin
          broadcast_host(owner, INV_HOST_ASID, '0);
          repeat (3) @(posedge clk);
          wait_sweep_set((set + 68) % 128);
        end
        1: flip_ram(victim_way, set, 103 + $urandom % 36);
        3: begin
          broadcast_host(owner, INV_HOST_ASID, '0);
          repeat (3) @(posedge clk);
          wait_sweep_set((set + 118) % 128);
        end
        default: ;
      endcase
      anchor = cycle;
      old_word = ram_word(victim_way, set);

      // Release the walk and start the clear
      release_at = (kind == 3) ? anchor + 9 + offset : anchor + 8;
      walk_release = release_at;
      send_at = (kind == 3) ? release_at : release_at + offset;
      while (cycle <= send_at) begin
        if (cycle == send_at && kind < 2) push_req(3, 1, owner, victim, ACC_LOAD, 0);
        if (cycle == send_at && kind == 2) broadcast_host(owner, INV_HOST_VA, victim);
        @(posedge clk);
      end

      // Check the set just after the fill and the clearing read's S2, before
      // the sweep of a filter can tidy it up
      while ((fc_fill < 0 || cf_read < 0 || cycle < fc_fill + 3 || cycle < cf_read + 5) &&
             cycle - send_at < 200)
        @(posedge clk);
      for (int w = 0; w < 6; w++)
      if (entry_valid(w, set) && ram_word(w, set) == old_word)
        fail($sformatf("cleared entry still valid in way %0d of set %0d", w, set));
      if (copies_of(c, fresh) != 1)
        fail($sformatf("fresh page held in %0d ways just after its fill", copies_of(c, fresh)));
      drain(3000);
      wait_filters_idle();
      fc_on = 0;
      cf_on = 0;
      walk_release = 0;
      repeat (4) @(posedge clk);

      delta = cf_read + 2 - fc_fill;
      found = cf_found ? "found" : "did not find";
      $display(
          "[%0d] clear_fill %s offset %0d set %0d: fill into way %0d (victim way %0d), clearing read in S2 %0d cycles after the fill %s the victim, fresh page in %0d ways",
          cycle, kind_name[kind], offset, set, fc_fill_way, victim_way, delta, found,
          copies_of(c, fresh));
      if (fc_fill < 0 || cf_read < 0 || (kind < 2 && fc_s2 < 0)) begin
        fail("clear-fill probes missed the fill or the clearing read");
        continue;
      end
      if (kind < 2 && fc_s2 - 2 != cf_read) fail("another read of the set came before the load");
      if (fc_fill_way == victim_way && cf_found && delta >= 0 && delta <= 1) begin
        hazard[delta]++;
        hazard_way[victim_way]++;
      end

      // Check the fill, the cleared entry and duplicates
      if (copies_of(c, fresh) != 1)
        fail($sformatf("fresh page held in %0d ways after its fill", copies_of(c, fresh)));
      bad = bad_entries(set);
      if (bad != 0) fail($sformatf("%0d stale or corrupt entries left in set %0d", bad, set));
      foreach (page[i])
      if (copies_of(owner, page[i]) > 1)
        fail($sformatf("page %h held in %0d ways", page[i], copies_of(owner, page[i])));

      // Require a walk for the clearing load
      if (kind < 2 && (!dir_done[3][1] || dir_serial[3][1] == 0))
        fail("load of the cleared entry did not walk");

      // Count the corrupt entry once when a read found it. Whether a read
      // that meets the fill of the corrupt way in S1 or S2 counts it is not
      // stated, so either count is taken there.
      if (kind == 1) begin
        int events = n_ras - ras_start;
        int counted = ras_total - total_start;
        bit met = fc_fill_way == victim_way && delta >= 0 && delta <= 1;
        $display("[%0d] clear_fill corrupt entry offset %0d: %0d events counting %0d", cycle,
                 offset, events, counted);
        if (!cf_found && events != 0)
          fail($sformatf("%0d parity events although no read found the corrupt entry", events));
        if (cf_found && !met && (events != 1 || counted != 1))
          fail($sformatf("corrupt entry found once gave %0d events counting %0d", events, counted));
        if (cf_found && met && (events > 1 || counted != events))
          fail($sformatf("corrupt entry met by the fill gave %0d events counting %0d", events,
                         counted));
        if (events == 1) begin
          bit [PA_W-1:0] a = ras_event_q[$][RASE_ADDR_LSB+:PA_W];
          if (int'(a[6:0]) != set || int'(a[9:7]) != victim_way)
            fail($sformatf("event names set %0d way %0d", a[6:0], a[9:7]));
        end
      end else if (n_ras != ras_start) begin
        fail($sformatf("%0d parity events without a corrupt entry", n_ras - ras_start));
      end

      // Look both pages up again: the fresh page hits, the victim is
      // answered from the table and then hits
      push_req(1, 0, c, fresh, ACC_LOAD, 0);
      drain(3000);
      if (dir_serial[1][0] != 0) fail("fresh page missed after its fill");
      m = map_of(owner, victim);
      push_req(3, 1, owner, victim, ACC_LOAD, 0);
      drain(3000);
      if (kind >= 2 && dir_serial[3][1] == 0) fail("invalidated victim hit after the clear");
      if (dir_status[3][1] != (m.present ? STATUS_OK : STATUS_FAULT))
        fail($sformatf("victim answered with status %0d", dir_status[3][1]));
      if (m.present) begin
        push_req(3, 1, owner, victim, ACC_LOAD, 0);
        drain(3000);
        if (dir_serial[3][1] != 0) fail("victim missed after its refetch");
      end
    end

    // Require clears in the fill's S1 and S2 cycles, for every way
    $display(
        "[%0d] clear_fill %s: %0d clears in S2 in the fill cycle, %0d in S1, ways 0 to 5 met %0d %0d %0d %0d %0d %0d times",
        cycle, kind_name[kind], hazard[0], hazard[1], hazard_way[0], hazard_way[1], hazard_way[2],
        hazard_way[3], hazard_way[4], hazard_way[5]);
    if (hazard[0] == 0 || hazard[1] == 0) fail("clear never met the fill as intended");
    foreach (hazard_way[w])
    if (hazard_way[w] == 0) fail($sformatf("clear never met a fill into way %0d", w));
    csr_scrub_en <= 1'b1;
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask

  // Pick a clean, writable global 4 KiB host page that neither host process
  // has looked up yet
  function automatic bit [35:0] global_page();
    for (int i = 0; i < 100000; i++) begin
      bit [35:0] v = {$urandom, $urandom} & 36'hfffffffff;
      map_t m = map_of(0, v);
      if (!m.present || m.size != SIZE_4K || m.gsize != SIZE_4K || !m.is_global) continue;
      if (!m.perm[PERM_W_BIT] || m.dirty) continue;
      if (copies_of(0, v) != 0 || copies_of(1, v) != 0) continue;
      return v;
    end
    return '0;
  endfunction

  // Two host processes load one global page at once, so each walk writes
  // its own copy. A store from the process whose copy sits in the higher
  // way hits both copies, picks the lower one and fails the dirty rule. Its
  // walk must not leave the page in two ways with the store's tag.
  task automatic test_global_store();
    int rounds = 0;
    p_error = 0;
    for (int r = 0; r < 4; r++) begin
      bit [35:0] v = global_page();
      int walks;
      int way0;
      int way1;
      int owner;
      int other;
      if (v == 0) begin
        fail("no clean global page found");
        return;
      end

      // Hold both walks so that neither load can hit the other's fill
      walk_release = cycle + 1000;
      walks = n_walks;
      push_req(1, 0, 0, v, ACC_LOAD, 0);
      push_req(3, 0, 1, v, ACC_LOAD, 0);
      while (n_walks - walks < 2 && walk_release > cycle) @(posedge clk);
      walk_release = 0;
      drain(3000);
      way0 = way_of(0, v);
      way1 = way_of(1, v);
      $display(
          "[%0d] global_store round %0d: page %h in way %0d for tag ID %0d, way %0d for tag ID %0d",
          cycle, r, v, way0, ctx_tagid[0], way1, ctx_tagid[1]);
      if (n_walks - walks != 2 || way0 < 0 || way1 < 0) begin
        fail("the two loads did not write two copies");
        continue;
      end

      // Store from the owner of the higher copy
      owner = (way0 > way1) ? 0 : 1;
      other = 1 - owner;
      walks = n_walks;
      push_req(5, 0, owner, v, ACC_STORE, 0);
      drain(3000);
      repeat (4) @(posedge clk);
      $display(
          "[%0d] global_store round %0d: store of tag ID %0d walked %0d times, copies %0d and %0d",
          cycle, r, ctx_tagid[owner], n_walks - walks, copies_of(owner, v), copies_of(other, v));
      if (!dir_done[5][0] || dir_status[5][0] != STATUS_OK)
        fail("store not answered with a translation");
      if (n_walks - walks != 1) fail("store to a clean page did not walk once");
      if (copies_of(owner, v) != 1)
        fail($sformatf(
             "page %h held in %0d ways for tag ID %0d", v, copies_of(owner, v), ctx_tagid[owner]));

      // The store's entry hits again
      push_req(5, 0, owner, v, ACC_STORE, 0);
      drain(3000);
      if (dir_serial[5][0] != 0) fail("store missed its own dirty entry");
      rounds++;
    end
    $display("PERF l2slice_global_store_rounds %0d", rounds);
  endtask

  // Stored tag of a page: mode, VMID, tag ID, stage-1 root, global and VPN
  function automatic bit [102:0] tag_of(int c, bit [35:0] vpn, bit [1:0] size, bit glob);
    return {at_size(vpn, size), glob, ctx_root[c], ctx_tagid[c], ctx_vmid[c], ctx_mode[c]};
  endfunction

  // Count the valid ways of a page's size that hold its tag
  function automatic int tag_copies(int c, bit [35:0] vpn, bit [1:0] size, bit glob,
                                    output int set);
    int n = 0;
    int first_way = (size == SIZE_4K) ? 0 : (size == SIZE_2M) ? 6 : 7;
    int last_way = (size == SIZE_4K) ? 5 : first_way;
    bit [102:0] tag = tag_of(c, vpn, size, glob);
    set = (size == SIZE_4K) ? int'(vpn[6:0]) : (size == SIZE_2M) ? int'(vpn[15:9]) :
        int'(vpn[24:18]);
    for (int w = first_way; w <= last_way; w++) begin
      bit [149:0] e = ram_word(w, set);
      if (entry_valid(w, set) && e[102:0] == tag) n++;
    end
    return n;
  endfunction

  // Pick a fresh, whole, non-global page of one size that a load passes
  function automatic bit [35:0] sized_page(int c, bit [1:0] size);
    int set;
    for (int i = 0; i < 200000; i++) begin
      bit [35:0] v = {$urandom, $urandom} & 36'hfffffffff;
      map_t m = map_of(c, v);
      if (!m.present || m.gsize != size || m.size != size || m.is_global) continue;
      if (!perm_ok(m.perm, m.dirty, ACC_LOAD, 0, 1)) continue;
      if (tag_copies(c, v, size, 0, set) != 0) continue;
      return v;
    end
    return '0;
  endfunction

  // Two loads of one nested page whose misses differ only in the stage-2
  // root, because the hypervisor moved the VM's root between them. The
  // second is sent at every delay from the cycle after the first to well
  // past the first fill. Both walks see the same tables, so both answers
  // must equal the table, and the page must never be valid in two ways.
  task automatic test_s2root_dup();
    string size_name[3] = '{"4 KiB", "2 MiB", "1 GiB"};
    bit [1:0] sizes[3] = '{SIZE_2M, SIZE_1G, SIZE_4K};
    int c = 2;
    bit [35:0] root_old = ctx_s2root[c];
    bit [35:0] root_new = ctx_s2root[c] ^ 36'h40;
    int rounds = 0;
    p_error = 0;
    p_ready = 100;
    walk_lat_min = 1;
    walk_lat_max = 1;
    foreach (sizes[k]) begin
      bit [1:0] size = sizes[k];
      int n_before = 0;
      int n_window = 0;
      int n_after = 0;
      int n_two_walks = 0;
      string dup_delays = "";
      for (int delay = 1; delay <= 30; delay++) begin
        bit [35:0] v = sized_page(c, size);
        int walks;
        int first_serial;
        int second_serial;
        int first_sent;
        int second_sent;
        int result_at;
        int fill_seen = -1;
        int most = 0;
        int most_at = -1;
        int copies;
        int set;
        int start;
        bit second_pushed;
        if (v == 0) begin
          fail($sformatf("no fresh %s page found", size_name[size]));
          return;
        end

        // Send the first load with the old root and hold its walk
        ctx_s2root[c] = root_old;
        ctx_s2root_moved[c] = 0;
        walks = n_walks;
        first_serial = walk_serial;
        walk_release = cycle + 1000;
        push_req(1, 2, c, v, ACC_LOAD, 0);
        start = cycle;
        first_sent = -1;
        second_pushed = 0;

        // Watch the page's ways every cycle until both loads are answered.
        // Move the root and send the second load after the delay.
        while (dreq_q.size() != 0 || req_open[1][2] || req_open[3][3] || walk_q.size() != 0 ||
               !second_pushed || cycle < first_sent + 40) begin
          @(posedge clk);
          copies = tag_copies(c, v, size, 0, set);
          if (copies > 0 && fill_seen < 0) fill_seen = cycle;
          if (copies > most) begin
            most = copies;
            most_at = cycle;
          end
          if (first_sent < 0 && req_open[1][2]) begin
            first_sent   = req_sent_at[1][2];
            walk_release = first_sent + 16;
          end
          if (first_sent >= 0 && !second_pushed && cycle >= first_sent + delay - 1) begin
            ctx_s2root_prev[c] = root_old;
            ctx_s2root[c] = root_new;
            ctx_s2root_moved[c] = 1;
            push_req(3, 3, c, v, ACC_LOAD, 0);
            second_pushed = 1;
          end
          if (cycle - start > 3000) begin
            fail("loads of the moved root not answered in 3000 cycles");
            break;
          end
        end
        repeat (4) @(posedge clk);
        copies = tag_copies(c, v, size, 0, set);
        second_sent = req_sent_at[3][3];
        second_serial = dir_serial[3][3];
        result_at = answered_at.exists(first_serial) ? answered_at[first_serial] : -1;
        rounds++;

        $display(
            "[%0d] s2root_dup %s delay %0d: page %h set %0d, second load sent %0d cycles from the first result and %0d from the fill, %0d walks, serials %0d and %0d, at most %0d copies",
            cycle, size_name[size], delay, v, set, second_sent - result_at,
            second_sent - fill_seen, n_walks - walks, dir_serial[1][2], second_serial, most);

        // Classify the send time against the first result and fill
        if (result_at >= 0 && fill_seen >= 0) begin
          if (second_sent < result_at) n_before++;
          else if (second_sent <= fill_seen) n_window++;
          else n_after++;
        end
        if (n_walks - walks == 2) n_two_walks++;

        // Check the answers and the walks that made them
        if (!dir_done[1][2] || dir_status[1][2] != STATUS_OK) fail("first load not answered");
        if (!dir_done[3][3] || dir_status[3][3] != STATUS_OK) fail("second load not answered");
        if (dir_serial[1][2] != first_serial) fail("first load not answered by its own walk");
        if (walk_s2root.exists(first_serial) && walk_s2root[first_serial] != root_old)
          fail("first walk did not carry the old stage-2 root");
        if (second_serial != 0) begin
          if (second_serial == first_serial)
            fail("second load joined the MSHR of the old stage-2 root");
          else if (walk_s2root[second_serial] != root_new)
            fail("second walk did not carry the new stage-2 root");
        end
        if (n_walks - walks > 2) fail($sformatf("%0d walks for two loads", n_walks - walks));
        if (fill_seen >= 0 && second_sent >= fill_seen + 2 && second_serial != 0)
          fail("second load walked although the page was written before it was sent");

        // One copy at the end, never two at any time
        if (most > 1) begin
          $display(
              "[%0d] s2root_dup %s delay %0d: page %h held in %0d ways of set %0d at cycle %0d",
              cycle, size_name[size], delay, v, most, set, most_at);
          dup_delays = $sformatf("%s %0d", dup_delays, delay);
        end else if (copies != 1) begin
          fail($sformatf("%s page %h in %0d ways after both loads", size_name[size], v, copies));
        end
        walk_release = 0;
      end

      // Every part of the sweep must have been reached
      $display(
          "[%0d] s2root_dup %s: %0d loads sent before the first result, %0d up to the fill, %0d after it, %0d rounds with two walks",
          cycle, size_name[size], n_before, n_window, n_after, n_two_walks);
      if (n_before == 0 || n_window == 0 || n_after == 0)
        fail($sformatf("%s sweep missed a part of the fill window", size_name[size]));
      if (n_two_walks == 0) fail($sformatf("no %s round walked both roots", size_name[size]));
      if (dup_delays != "")
        fail($sformatf("%s page held in two ways at delays%s", size_name[size], dup_delays));
    end
    ctx_s2root[c] = root_old;
    ctx_s2root_moved[c] = 0;
    $display("PERF l2slice_s2root_dup_rounds %0d", rounds);
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask


  // Answer-only marks

  // A fresh 4 KiB page of a context that no request has used
  function automatic bit [35:0] fresh_page(int c);
    for (int i = 0; i < 1000; i++) begin
      bit [35:0] v = {4'h7, 32'($urandom)};
      map_t m = map_of(c, v);
      if (m.present && m.size == SIZE_4K && m.gsize == SIZE_4K && m.perm[PERM_R] && m.perm[PERM_U])
        return v;
    end
    return '0;
  endfunction

  function automatic bit [INVD_W-1:0] vmid_desc(int c);
    bit [INVD_W-1:0] d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_S2_VMID;
    d[INVD_VMID_LSB+:VMID_W] = ctx_vmid[c];
    return d;
  endfunction

  function automatic bit [INVD_W-1:0] asid_desc(int c);
    bit [INVD_W-1:0] d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_HOST_ASID;
    d[INVD_TAGID_LSB+:TAGID_W] = ctx_tagid[c];
    return d;
  endfunction

  // Broadcast one descriptor, seen by the slice two cycles later
  task automatic send_desc(bit [INVD_W-1:0] d);
    while (inv_state != 0) @(posedge clk);
    bc_list.delete();
    bc_list.push_back(d);
    start_batch();
  endtask

  task automatic wait_idle();
    while (inv_state != 0) @(posedge clk);
    drain(5000);
  endtask

  // Check a marked request's answer, then that the page is walked again by
  // an unmarked miss, written, and hit
  task automatic check_marked_round(int c, bit [35:0] v, string what);
    int serial = dir_serial[1][2];
    if (!dir_done[1][2]) fail($sformatf("%s: request not answered", what));
    if (!dir_mmark[1][2]) return;
    if (serial != 0 && !dir_ao[1][2]) fail($sformatf("%s: answer without the flag", what));
    if (serial != 0 && written_serial.exists(serial))
      fail($sformatf("%s: marked walk %0d written into the array", what, serial));

    // Load the page again once the descriptor's filter has retired, if the
    // edited tables still map it
    wait_filters_idle();
    begin
      map_t m = map_of(c, v);
      if (!m.present || m.size != SIZE_4K || m.gsize != SIZE_4K || !m.perm[PERM_R] ||
          !m.perm[PERM_U])
        return;
    end
    n_reloads++;
    push_req(3, 3, c, v, ACC_LOAD, 0);
    wait_idle();
    if (dir_status[3][3] != STATUS_OK) fail($sformatf("%s: later load not answered", what));
    else if (serial != 0 && dir_serial[3][3] == 0 && !written_serial.exists(serial))
      fail($sformatf("%s: later load hit a page that no unmarked walk wrote", what));
    else if (dir_serial[3][3] != 0) begin
      if (dir_ao[3][3]) fail($sformatf("%s: unmarked load answered answer-only", what));
      if (!written_serial.exists(dir_serial[3][3]))
        fail($sformatf("%s: unmarked walk %0d not written", what, dir_serial[3][3]));
      push_req(3, 4, c, v, ACC_LOAD, 0);
      wait_idle();
      if (dir_serial[3][4] != 0) fail($sformatf("%s: third load missed", what));
    end
  endtask

  task automatic test_mark();
    int c = 2;
    int host = 0;
    int rounds = 0;
    int marked_rounds = 0;
    int n_crossed_merge = 0;
    string need[$] = '{"arriving", "input queue", "S0", "S1", "S2", "S3",
                       "MSHR before its walk", "walk request taken", "MSHR walking",
                       "parked", "replay S0", "replay S1", "replay S2", "replay S3"};
    p_error = 0;
    p_ready = 100;
    walk_lat_min = 12;
    walk_lat_max = 12;
    mk_on = 1;
    mk_tlb = 1;
    mk_mq = 2;

    // A descriptor at every offset from the request's send to its answer
    for (int k = -2; k < 32; k++) begin
      bit [35:0] v = fresh_page(c);
      if (k < 0) begin
        send_desc(vmid_desc(c));
        repeat (-k - 1) @(posedge clk);
        push_req(1, 2, c, v, ACC_LOAD, 0);
      end else begin
        push_req(1, 2, c, v, ACC_LOAD, 0);
        while (!req_open[1][2]) @(posedge clk);
        repeat (k) @(posedge clk);
        send_desc(vmid_desc(c));
      end
      wait_idle();
      rounds++;
      if (dir_mmark[1][2]) marked_rounds++;
      check_marked_round(c, v, $sformatf("offset %0d", k));
    end
    $display("[%0d] mark: %0d offsets, %0d requests marked", cycle, rounds, marked_rounds);

    // A request held in the input queue, with no return credit left
    for (int k = 0; k < 4; k++) begin
      bit [35:0] hv = fresh_page(host);
      bit [35:0] v = fresh_page(c);
      push_req(5, 0, host, hv, ACC_LOAD, 0);
      wait_idle();
      p_credit = 0;
      for (int i = 0; i < XBAR_RET_CREDITS; i++) push_req(6 + i, 0, host, hv, ACC_LOAD, 0);
      repeat (12) @(posedge clk);
      push_req(1, 2, c, v, ACC_LOAD, 0);
      while (!req_open[1][2]) @(posedge clk);
      repeat (3 + k) @(posedge clk);
      send_desc(vmid_desc(c));
      repeat (6) @(posedge clk);
      p_credit = 100;
      wait_idle();
      rounds++;
      if (!dir_mmark[1][2]) fail("request in the input queue not marked");
      check_marked_round(c, v, $sformatf("input queue %0d", k));
    end

    // A parked request, then its replay, with every MSHR walking
    for (int k = 0; k < 24; k++) begin
      bit [35:0] v = fresh_page(c);
      int release_at;
      walk_release = cycle + 100000;
      for (int i = 0; i < NUM_MSHRS; i++) push_req(4 + i, 1, host, fresh_page(host), ACC_LOAD, 0);
      while (!(&dut.u_mshr.ms_valid_q)) @(posedge clk);
      push_req(1, 2, c, v, ACC_LOAD, 0);
      while (dut.u_mshr.rp_count_q == 0) @(posedge clk);
      if (k == 0) begin
        send_desc(vmid_desc(c));
        repeat (8) @(posedge clk);
      end
      walk_release = cycle;
      release_at = cycle;
      if (k > 0) begin
        repeat (k - 1) @(posedge clk);
        send_desc(vmid_desc(c));
      end
      wait_idle();
      rounds++;
      if (k == 0 && !dir_mmark[1][2]) fail("parked request not marked");
      check_marked_round(c, v, $sformatf("park offset %0d", k));
    end

    // A marked MSHR takes no later miss of its key
    begin
      bit [35:0] v = fresh_page(c);
      int first;
      walk_release = cycle + 100000;
      push_req(1, 2, c, v, ACC_LOAD, 0);
      while (!dut.u_mshr.ms_valid_q[0] && !(|dut.u_mshr.ms_valid_q)) @(posedge clk);
      repeat (8) @(posedge clk);
      send_desc(vmid_desc(c));
      while (inv_state != 0) @(posedge clk);
      push_req(3, 3, c, v, ACC_LOAD, 0);
      repeat (20) @(posedge clk);
      walk_release = cycle;
      wait_idle();
      wait_filters_idle();
      first = dir_serial[1][2];
      if (!dir_ao[1][2]) fail("marked MSHR answered without the flag");
      if (dir_serial[3][3] == first) fail("a later miss joined a marked MSHR");
      if (dir_ao[3][3]) fail("the later miss was answered answer-only");
      if (written_serial.exists(first)) fail("marked MSHR wrote the array");
      if (dir_status[3][3] == STATUS_OK && !written_serial.exists(dir_serial[3][3]))
        fail("the later miss's walk was not written");
      rounds++;
    end

    // A miss crossed by another context's descriptor merges into nothing
    for (int k = 0; k < 8; k++) begin
      bit [35:0] v = fresh_page(c);
      walk_release = cycle + 100000;
      push_req(1, 3, c, v, ACC_LOAD, 0);
      while (!(|dut.u_mshr.ms_valid_q)) @(posedge clk);
      repeat (4) @(posedge clk);
      push_req(1, 2, c, v, ACC_LOAD, 0);
      while (!req_open[1][2]) @(posedge clk);
      repeat (k % 4) @(posedge clk);
      send_desc(asid_desc(host));
      repeat (20) @(posedge clk);
      walk_release = cycle;
      wait_idle();
      rounds++;
      if (dir_ao[1][3]) fail("unmarked MSHR answered answer-only");
      if (mk_last.substr(0, 4) == "MSHR") begin
        if (dir_serial[1][2] != dir_serial[1][3]) fail("a miss of an open key did not merge");
        if (dir_ao[1][2]) fail("answer-only flag on a merged miss");
      end else if (mk_last != "answered") begin
        n_crossed_merge++;
        if (dir_serial[1][2] == dir_serial[1][3]) fail("a crossed miss merged into an unmarked MSHR");
        if (!dir_ao[1][2]) fail("a crossed miss answered without the flag");
      end
    end
    if (n_crossed_merge == 0) fail("no miss was crossed before it reached the MSHRs");

    mk_on = 0;
    $display("[%0d] mark: %0d rounds, %0d answer-only answers", cycle, rounds, n_ao);
    foreach (mk_seen[w]) $display("[%0d] mark: descriptor met the request %0d times: %s",
                                  cycle, mk_seen[w], w);
    foreach (need[i]) if (!mk_seen.exists(need[i]))
      fail($sformatf("no descriptor met a request %s", need[i]));
    if (marked_rounds == 0 || marked_rounds == 34) fail("offset sweep did not reach both sides");
    $display("[%0d] mark: %0d marked pages loaded again", cycle, n_reloads);
    if (n_reloads == 0) fail("no marked page was loaded again");
    $display("PERF l2slice_mark_rounds %0d", rounds);
    walk_lat_min = 4;
    walk_lat_max = 40;
    p_ready = 70;
  endtask

  // Steady miss traffic with every MSHR busy. The waits must stay within
  // the specification's bound, computed from the longest walk seen.
  task automatic test_starve();
    int park_bound;
    int answer_bound;
    int full_cycles = 0;
    int parked_cycles = 0;

    // Pick keys that fault for every access
    for (int i = 0; i < 4000 && hot_key.size() < 4; i++) begin
      int c = $urandom % NUM_CTX;
      bit [35:0] v = {$urandom, $urandom} & 36'hfffffffff;
      map_t m = map_of(c, v);
      if (!m.present) begin
        hot_ctx.push_back(c);
        hot_key.push_back(v);
      end
    end
    if (hot_key.size() == 0) fail("no faulting key found");

    inv_on = 0;
    p_req = 95;
    p_credit = 100;
    p_error = 0;
    walk_lat_min = 100;
    walk_lat_max = 300;
    fresh_pct = 75;
    hot_pct = 80;
    $display("[%0d] starve: fresh pages and %0d faulting keys, walks of %0d to %0d cycles", cycle,
             hot_key.size(), walk_lat_min, walk_lat_max);
    for (int k = 0; k < 6; k++) begin
      repeat (5000) begin
        @(posedge clk);
        if (&dut.u_mshr.ms_valid_q) full_cycles++;
        if (dut.u_mshr.rp_count_q != 0) parked_cycles++;
      end
      $display("[%0d] starve: %0d sent, %0d answered, %0d walks, %0d parked, worst park %0d",
               cycle, n_sent, n_ret, n_walks, n_parked, max_park);
    end
    traffic_on = 0;
    drain(20000);

    // Bound of the specification with the walk time of this run
    park_bound   = park_bound_of_run();
    answer_bound = answer_bound_of_run();
    $display("PERF l2slice_starve_all_mshrs_busy_pct %0d", full_cycles * 100 / 30000);
    $display("PERF l2slice_starve_longest_walk_cycles %0d", max_walk);
    $display("PERF l2slice_starve_max_park_cycles %0d (bound %0d)", max_park, park_bound);
    $display("PERF l2slice_starve_max_answer_cycles %0d (bound %0d)", max_answer, answer_bound);
    if (full_cycles < 15000) fail("the MSHRs were not kept busy");
    if (parked_cycles < 15000) fail("misses were not kept parked");
    if (max_park > park_bound) fail("a parked miss waited past the bound");
    if (max_answer > answer_bound) fail("a miss was answered past the bound");
  endtask

  // Cancellation tests

  // A fresh 4 KiB page that a user load can use, writable or read-only
  function automatic bit [35:0] cancel_page(int c, bit writable);
    for (int i = 0; i < 4000; i++) begin
      bit [35:0] v = {4'h6, 32'($urandom)};
      map_t m = map_of(c, v);
      if (m.present && m.size == SIZE_4K && m.gsize == SIZE_4K && m.perm[PERM_R] &&
          m.perm[PERM_U] && m.perm[PERM_W_BIT] == writable)
        return v;
    end
    return '0;
  endfunction

  task automatic send_at(int tlb, int mq, int c, bit [35:0] v, bit [1:0] acc, int at, bit dead);
    dreq_t d;
    d.tlb = tlb;
    d.mq = mq;
    d.c = c;
    d.vpn = v;
    d.acc = acc;
    d.user = 1;
    d.at = at;
    d.dead = dead;
    dreq_q.push_back(d);
  endtask

  task automatic wait_walks(int n, int limit);
    int start = cycle;
    while (n_walks < n) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("walk %0d not taken within %0d cycles", n, limit));
        return;
      end
    end
  endtask

  task automatic check_cancelled(int t, int q, string what);
    if (!dir_done[t][q]) fail($sformatf("%s: %0d/%0d not answered", what, t, q));
    else if (dir_status[t][q] != STATUS_CANCELLED)
      fail($sformatf("%s: %0d/%0d got status %0d, not CANCELLED", what, t, q, dir_status[t][q]));
  endtask

  task automatic check_ok(int t, int q, string what);
    if (!dir_done[t][q]) fail($sformatf("%s: %0d/%0d not answered", what, t, q));
    else if (dir_status[t][q] != STATUS_OK)
      fail($sformatf("%s: %0d/%0d got status %0d, not a translation", what, t, q, dir_status[t][q]));
  endtask

  // A dead lookup at S2, hit or miss, with the bit rising from its arrival
  // to its S3 cycle
  task automatic test_cancel_s2();
    int c = 0;
    bit [35:0] v;
    int walks;
    bit [6:0] tree;
    p_error = 0;
    walk_lat_min = 10;
    walk_lat_max = 10;
    for (int k = 0; k < 4; k++) begin
      // Warm a page, then look it up dead
      v = cancel_page(c, 1);
      push_req(1, 0, c, v, ACC_LOAD, 1);
      drain(2000);
      check_ok(1, 0, "cancel_s2 warm");
      walks = n_walks;
      tree = dut.l2_plru_q[v[6:0]];
      send_at(1, 1, c, v, ACC_LOAD, cycle + 4, 0);
      orphan_at[1][1] = cycle + 4 + k;
      drain(2000);
      if (k < 3) begin
        check_cancelled(1, 1, $sformatf("cancel_s2 hit, bit %0d cycles after arrival", k));
        if (dir_pre_at[1][1] - req_sent_at[1][1] != 3)
          fail($sformatf("dead hit announced %0d cycles after arrival, not at S2",
                         dir_pre_at[1][1] - req_sent_at[1][1]));
        if (dut.l2_plru_q[v[6:0]] != tree) fail("dead hit moved the PLRU tree");
      end else begin
        check_ok(1, 1, "cancel_s2 hit, bit after S2");
      end
      if (n_walks != walks) fail("dead hit walked");

      // Miss a fresh page dead
      v = cancel_page(c, 1);
      walks = n_walks;
      send_at(1, 2, c, v, ACC_LOAD, cycle + 4, 0);
      orphan_at[1][2] = cycle + 4 + k;
      drain(2000);
      check_cancelled(1, 2, $sformatf("cancel_s2 miss, bit %0d cycles after arrival", k));
      if (k < 3) begin
        if (dir_pre_at[1][2] - req_sent_at[1][2] != 3)
          fail($sformatf("dead miss announced %0d cycles after arrival, not at S2",
                         dir_pre_at[1][2] - req_sent_at[1][2]));
        if (n_walks != walks) fail("dead miss at S2 walked");
      end

      // The page is still loaded as usual
      push_req(1, 3, c, v, ACC_LOAD, 1);
      drain(2000);
      check_ok(1, 3, "cancel_s2 load after a dead miss");
    end
    $display("[%0d] cancel_s2: %0d requests cancelled", cycle, n_cancelled);
  endtask

  // Dead waiters beside live ones, and after a fault of another class
  task automatic test_cancel_waiter();
    int c = 0;
    bit [35:0] v;
    int walks;
    p_error = 0;
    walk_lat_min = 60;
    walk_lat_max = 60;

    // Three loads merge, the middle one is dead
    v = cancel_page(c, 1);
    walks = n_walks;
    send_at(1, 2, c, v, ACC_LOAD, 0, 0);
    send_at(3, 2, c, v, ACC_LOAD, 0, 0);
    send_at(5, 2, c, v, ACC_LOAD, 0, 0);
    wait_walks(walks + 1, 200);
    repeat (10) @(posedge clk);
    orphan_at[3][2] = cycle + 1;
    drain(3000);
    check_ok(1, 2, "cancel_waiter live");
    check_ok(5, 2, "cancel_waiter live");
    check_cancelled(3, 2, "cancel_waiter dead");
    if (dir_serial[1][2] != dir_serial[5][2]) fail("live waiters answered by different walks");
    if (n_walks != walks + 1) fail($sformatf("%0d walks for one page", n_walks - walks));

    // A store faults on a read-only page, and the merged load is dead
    v = cancel_page(c, 0);
    walks = n_walks;
    send_at(3, 3, c, v, ACC_STORE, 0, 0);
    send_at(1, 3, c, v, ACC_LOAD, 0, 0);
    wait_walks(walks + 1, 200);
    repeat (10) @(posedge clk);
    orphan_at[1][3] = cycle + 1;
    drain(3000);
    if (!dir_done[3][3] || dir_status[3][3] != STATUS_FAULT) fail("cancel_waiter: store did not fault");
    check_cancelled(1, 3, "cancel_waiter dead load after a store fault");
    if (n_walks != walks + 1) fail("a dead waiter of another class made the MSHR walk again");

    // The same with the store dead and the load live
    v = cancel_page(c, 0);
    walks = n_walks;
    send_at(3, 4, c, v, ACC_STORE, 0, 0);
    send_at(1, 4, c, v, ACC_LOAD, 0, 0);
    wait_walks(walks + 1, 200);
    repeat (10) @(posedge clk);
    orphan_at[3][4] = cycle + 1;
    drain(3000);
    check_cancelled(3, 4, "cancel_waiter dead store");
    check_ok(1, 4, "cancel_waiter live load");
    if (n_walks != walks + 2) fail("the live load was not walked for");
    $display("[%0d] cancel_waiter: done", cycle);
  endtask

  // An all-dead MSHR whose walk request the walker has not taken, with the
  // walker's ready rising around the cancel cycle
  task automatic test_cancel_withdraw();
    int c = 0;
    bit [35:0] v;
    int walks;
    int t0;
    int last_valid;
    bit seen_taken = 0;
    bit seen_withdrawn = 0;
    p_error = 0;
    walk_lat_min = 20;
    walk_lat_max = 20;
    for (int k = -3; k <= 3; k++) begin
      v = cancel_page(c, 1);
      walks = n_walks;
      ready_from = 1 << 30;
      push_req(1, 5, c, v, ACC_LOAD, 1);
      while (!wreq_valid) @(posedge clk);
      repeat (5) @(posedge clk);
      // The slice sees the bit and decides in t0 + 1, so the request falls
      // in t0 + 2 unless the walker took it by t0 + 1
      t0 = cycle + 2;
      orphan_at[1][5] = t0;
      ready_from = (k == 3) ? (1 << 30) : t0 + 1 + k;
      last_valid = 0;
      while (cycle < t0 + 8) begin
        @(posedge clk);
        if (wreq_valid) last_valid = cycle;
      end
      ready_from = -1;
      drain(3000);
      check_cancelled(1, 5, $sformatf("cancel_withdraw ready at %0d", k));
      if (n_walks == walks) begin
        seen_withdrawn = 1;
        if (last_valid > t0 + 3)
          fail($sformatf("walk request still offered %0d cycles after the bit", last_valid - t0));
      end else begin
        seen_taken = 1;
        if (k > 1) fail("walk request taken after its withdrawal");
      end
    end
    if (!seen_taken || !seen_withdrawn) fail("cancel_withdraw: missed a withdrawal or a take");
    $display("[%0d] cancel_withdraw: %0d walks cancelled at the walker", cycle, n_wcancel);
  endtask

  // An all-dead MSHR whose walk is outstanding: each kind of result
  task automatic test_cancel_walk();
    int c = 0;
    bit [35:0] v;
    int walks;
    int t0;
    int rise;
    p_error = 0;
    walk_lat_min = 80;
    walk_lat_max = 80;
    for (int kind = 0; kind < 4; kind++) begin
      // Translation, fault, error and CANCELLED results
      v = cancel_page(c, kind != 1);
      p_error = (kind == 2) ? 100 : 0;
      cancel_reply = (kind == 3) ? 1 : 0;
      walks = n_walks;
      push_req(1, 6, c, v, (kind == 1) ? ACC_STORE : ACC_LOAD, 1);
      wait_walks(walks + 1, 200);
      repeat (5) @(posedge clk);
      t0 = cycle + 1;
      orphan_at[1][6] = t0;
      rise = -1;
      while (dir_done[1][6] == 0 || rise < 0) begin
        @(posedge clk);
        if (wcancel != 0 && rise < 0) rise = cycle;
        if (cycle > t0 + 400) break;
      end
      if (rise < 0) fail("cancel_walk: wcancel never rose");
      else if (rise - t0 > 3) fail($sformatf("wcancel rose %0d cycles after the bit", rise - t0));
      drain(3000);
      check_cancelled(1, 6, $sformatf("cancel_walk result kind %0d", kind));
      repeat (3) @(posedge clk);
      if (wcancel != 0) fail("wcancel high after the MSHR freed");
      if (copies_of(c, v) != 0) fail("cancelled walk's translation written");

      // A live load of the page walks again
      p_error = 0;
      cancel_reply = 0;
      walks = n_walks;
      push_req(1, 7, c, v, ACC_LOAD, 1);
      drain(3000);
      check_ok(1, 7, "cancel_walk reload");
      if (n_walks != walks + 1) fail("reload after a cancelled walk did not walk");
    end
    $display("[%0d] cancel_walk: %0d walks cancelled at the walker", cycle, n_wcancel);
  endtask

  // The park queue full, its head and the entries behind it dead
  task automatic test_cancel_park();
    int c = 0;
    int t0;
    p_error = 0;
    walk_lat_min = 300;
    walk_lat_max = 300;
    for (int i = 0; i < 8; i++) send_at(2 * i + 1, 0, c, cancel_page(c, 1), ACC_LOAD, 0, 0);
    for (int i = 0; i < 4; i++) send_at(2 * i + 1, 1, c, cancel_page(c, 1), ACC_LOAD, 0, 0);
    t0 = cycle;
    while (dut.u_mshr.rp_count_q != 4) begin
      @(posedge clk);
      if (cycle - t0 > 200) begin
        fail("cancel_park: park queue did not fill");
        return;
      end
    end
    repeat (5) @(posedge clk);

    // A dead head leaves at once, the others stay
    orphan_at[1][1] = cycle + 1;
    repeat (40) @(posedge clk);
    check_cancelled(1, 1, "cancel_park head");
    if (dut.u_mshr.rp_count_q != 3) fail("cancel_park: queue did not keep the live entries");

    // A dead entry behind the live head waits
    orphan_at[5][1] = cycle + 1;
    repeat (40) @(posedge clk);
    if (dir_done[5][1]) fail("cancel_park: dead entry passed the live head");
    if (dut.u_mshr.rp_count_q != 3) fail("cancel_park: queue lost an entry");

    // The head dies, and both dead entries leave before any MSHR frees
    orphan_at[3][1] = cycle + 1;
    repeat (60) @(posedge clk);
    check_cancelled(3, 1, "cancel_park second head");
    check_cancelled(5, 1, "cancel_park entry behind the head");
    if (dut.u_mshr.rp_count_q != 1) fail("cancel_park: dead entries still parked");
    if (dut.u_mshr.ms_valid_q != 8'hff) fail("cancel_park: an MSHR freed early, test is void");
    drain(5000);
    check_ok(7, 1, "cancel_park live entry");
    $display("[%0d] cancel_park: longest dead head wait %0d cycles", cycle, max_dead_head);
  endtask

  // The bit rising at every offset around the MSHR's walk result
  task automatic test_cancel_offset();
    int c = 0;
    bit [35:0] v;
    int walks;
    int t_take;
    int t_rise;
    int t_accept;
    bit seen[int];
    p_error = 0;
    walk_lat_min = 30;
    walk_lat_max = 30;
    for (int k = -5; k <= 5; k++) begin
      v = cancel_page(c, 1);
      walks = n_walks;
      push_req(1, 0, c, v, ACC_LOAD, 1);
      wait_walks(walks + 1, 200);
      t_accept = cycle;
      // The walker answers 30 cycles after its accept and the MSHR takes
      // the result one cycle later
      orphan_at[1][0] = t_accept + 30 + k;
      t_take = -1;
      t_rise = -1;
      while (!dir_done[1][0]) begin
        @(posedge clk);
        if (dut.u_mshr.rsp_take && t_take < 0) t_take = cycle;
        if (dut.l2_orphan_q[1*MQ_ENTRIES+0] && t_rise < 0) t_rise = cycle;
        if (cycle > t_accept + 500) break;
      end
      drain(3000);
      if (!dir_done[1][0]) fail("cancel_offset: request not answered");
      if (t_rise >= 0 && t_take >= 0) begin
        seen[t_rise - t_take] = 1;
        // A bit seen in or before the result cycle cancels the walk's write
        if (t_rise <= t_take && copies_of(c, v) != 0)
          fail($sformatf("cancel_offset %0d: result written after the cancel", t_rise - t_take));
      end
    end
    for (int k = -2; k <= 3; k++)
      if (!seen.exists(k)) fail($sformatf("cancel_offset: offset %0d not reached", k));
    $display("[%0d] cancel_offset: %0d offsets reached", cycle, seen.size());
  endtask

  // A live miss of the page in each cycle after its MSHR cancelled
  task automatic test_cancel_refetch();
    int c = 0;
    bit [35:0] v;
    int walks;
    int t0;
    int serial_a;
    p_error = 0;
    walk_lat_min = 80;
    walk_lat_max = 80;
    for (int k = -1; k <= 10; k++) begin
      v = cancel_page(c, 1);
      walks = n_walks;
      push_req(1, 5, c, v, ACC_LOAD, 1);
      wait_walks(walks + 1, 200);
      serial_a = walk_serial - 1;
      // The bit reaches the slice in t0 + 1, the cancel cycle, and the live
      // miss reaches S3 in t0 + 1 + k
      t0 = cycle + 6;
      orphan_at[1][5] = t0;
      send_at(3, 5, c, v, ACC_LOAD, t0 + k - 3, 0);
      drain(3000);
      check_cancelled(1, 5, $sformatf("cancel_refetch dead miss, offset %0d", k));
      check_ok(3, 5, $sformatf("cancel_refetch live miss, offset %0d", k));
      if (k >= 1 && dir_serial[3][5] == serial_a)
        fail($sformatf("live miss %0d cycles after the cancel got the cancelled walk", k));
      if (k >= 1 && n_walks != walks + 2)
        fail($sformatf("live miss %0d cycles after the cancel did not walk", k));
    end
    $display("[%0d] cancel_refetch: done", cycle);
  endtask

  // Run

  initial begin
    int run_cycles = 30000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_l2slice: test %s seed %0d", test_name, seed);

    // Contexts: two host processes, two guest processes sharing PCID 0
    // under one VMID with different roots, another VMID, stage 2 off
    ctx_mode  = '{MODE_HOST, MODE_HOST, MODE_NESTED, MODE_NESTED, MODE_NESTED, MODE_S2OFF};
    ctx_vmid  = '{16'd0, 16'd0, 16'd5, 16'd5, 16'd6, 16'd5};
    ctx_tagid = '{12'd1, 12'd2, 12'd0, 12'd0, 12'd3, 12'd1};
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_root[c]   = 36'h100 + 36'(c * 16);
      ctx_s2root[c] = (ctx_mode[c] == MODE_NESTED) ? 36'h9000 + 36'(c) : 36'd0;
    end

    // Give both host processes one root, so that only the tag ID tells their entries apart
    if ($test$plusargs("shared_root")) ctx_root[1] = ctx_root[0];

    // Pages in four 1 GiB regions, several sharing L2 sets
    for (int i = 0; i < NUM_VPN; i++) begin
      bit [35:0] base = 36'(i % 4) << 18;
      vpn_pool[i] = base | 36'(((i / 4) % 3) << 9) | 36'((i / 16) * 128 + ((i * 7) % 16));
    end

    sreq_valid = 0;
    sreq = '0;
    l1_orphan = '0;
    ret_credit = 0;
    wreq_ready = 0;
    wrsp_valid = 0;
    wrsp_mshr = 0;
    wrsp_rec = '0;
    sdn_bc_valid = 0;
    sdn_bc_desc = '0;
    sdn_bc_epoch = 0;
    sdn_bc_first = 0;
    sdn_bc_last = 0;
    sdn_bc_single = 0;
    csr_scrub_en = 1;
    csr_scrub_interval = 16'd1024;

    if (test_name == "parity") csr_scrub_interval = 16'd32;
    if (test_name == "merge" || test_name == "align" || test_name == "scrub" ||
        test_name == "replace" || test_name == "count" || test_name == "window" ||
        test_name == "window_inv" || test_name == "fill_clear" ||
        test_name == "global_store" || test_name == "s2root_dup" || test_name == "mark" ||
        test_name == "fill_clear_hidden" || test_name == "fill_clear_corrupt" ||
        test_name == "fill_clear_probe" || test_name == "fill_clear_sweep" ||
        (test_name.len() > 7 && test_name.substr(0, 6) == "cancel_" && test_name != "cancel_random")) begin
      traffic_on = 0;
      inv_on = 0;
    end

    apply_reset(3);

    case (test_name)
      "merge":   test_merge();
      "align":   test_align();
      "sweep":   test_sweep();
      "parity":  test_parity();
      "count":   test_count();
      "scrub":   test_scrub();
      "replace": test_replace();
      "window":  test_window();
      "window_inv": test_window_inv();
      "fill_clear": test_fill_clear();
      "fill_clear_hidden": test_clear_fill(0);
      "fill_clear_corrupt": test_clear_fill(1);
      "fill_clear_probe": test_clear_fill(2);
      "fill_clear_sweep": test_clear_fill(3);
      "global_store": test_global_store();
      "s2root_dup": test_s2root_dup();
      "mark": test_mark();
      "starve":  test_starve();
      "cancel_s2": test_cancel_s2();
      "cancel_waiter": test_cancel_waiter();
      "cancel_withdraw": test_cancel_withdraw();
      "cancel_walk": test_cancel_walk();
      "cancel_park": test_cancel_park();
      "cancel_offset": test_cancel_offset();
      "cancel_refetch": test_cancel_refetch();
      "cancel_random": begin
        p_orphan_pm = 100;
        cancel_reply = 2;
        for (int k = 0; k < run_cycles / 5000; k++) begin
          repeat (5000) @(posedge clk);
          $display("[%0d] %0d sent, %0d answered, %0d cancelled, %0d walks cancelled", cycle,
                   n_sent, n_ret, n_cancelled, n_wcancel);
        end
        p_orphan_pm = 0;
      end
      "reset": begin
        for (int r = 0; r < 3; r++) begin
          repeat (3000 + $urandom % 3000) @(posedge clk);
          $display("[%0d] reset in mid-traffic (%0d requests answered so far)", cycle, n_ret);
          apply_reset(2 + $urandom % 3);
        end
        repeat (5000) @(posedge clk);
      end
      default: begin
        if (test_name != "random") fail($sformatf("unknown test %s", test_name));
        for (int k = 0; k < run_cycles / 5000; k++) begin
          repeat (5000) @(posedge clk);
          $display("[%0d] %0d sent, %0d answered, %0d hits, %0d walks, %0d batches", cycle, n_sent,
                   n_ret, n_hits, n_walks, inv_batches);
        end
      end
    endcase

    // Let everything finish
    traffic_on = 0;
    inv_on = 0;
    drain(20000);
    repeat (20) @(posedge clk);

    $display("summary: %0d sent, %0d answered, %0d hits, %0d forwarded, %0d faults, %0d dropped",
             n_sent, n_ret, n_hits, n_fwd, n_faults, n_drops);
    $display(
        "summary: %0d walks (%0d splintered results), %0d batches, %0d acks, %0d parity events",
        n_walks, n_splinter, inv_batches, inv_acks, n_ras);
    if (n_hits > 0) $display("PERF l2slice_hit_notice_cycles %0d", min_hit_latency);
    if (n_orphaned > 0)
      $display("PERF l2slice_cancel %0d orphaned, %0d cancelled, %0d walks cancelled, longest dead park head %0d cycles",
               n_orphaned, n_cancelled, n_wcancel, max_dead_head);
    if (inv_acks > 0) $display("PERF l2slice_max_ack_cycles %0d", inv_max_latency);
    if (sweeps_done > 0) $display("PERF l2slice_max_sweep_cycles %0d", sweep_max);
    if (filter_ends > 0) $display("PERF l2slice_max_filter_cycles %0d", filter_max);

    if (inv_acks != inv_batches) fail("acknowledgments do not match batches");
    if (test_name == "cancel_random" && (n_cancelled < 100 || n_wcancel == 0 || n_late_orphan == 0))
      fail("random cancel run did not reach cancelled lookups, walk cancels and late orphans");
    if (test_name == "random" && (n_hits == 0 || n_fwd == 0 || n_faults == 0 || n_drops == 0 ||
                                  n_splinter == 0))
      fail("random run did not reach hits, forwards, faults, drops and splintered results");
    if (n_hits > 0 && min_hit_latency != 3 && test_name != "starve")
      fail($sformatf("uncontended hit notice took %0d cycles from the request", min_hit_latency));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
