// L1 TLB unit testbench

module tb_l1tlb;
  parameter ENTRIES = 48;
  parameter NUM_PORTS = 2;
  parameter IS_ITLB = 0;
  parameter CORE_ID = 5;
  `include "pst_defs.vh"

  localparam NP = NUM_PORTS;
  localparam NCTX = 8;
  // VPN field of an array tag
  localparam TAG_VPN_LSB = 67;

  // Clock and reset
  // Assert reset with an edge before the clock starts, so the asynchronous
  // reset takes effect ahead of the first sampled edge.
  reg clk = 1'b0;
  reg rst_n = 1'b1;
  initial begin
    #1 rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  // Unit ports
  reg [CTX_W-1:0] csr_ctx;
  reg [NP-1:0] lk_req_valid;
  wire [NP-1:0] lk_req_ready;
  reg [NP*LK_ID_W-1:0] lk_req_id;
  reg [NP*VA_W-1:0] lk_req_va;
  reg [NP*ACC_W-1:0] lk_req_acc;
  reg [NP-1:0] lk_req_user;
  wire [NP-1:0] lk_rsp_valid;
  wire [NP*LK_ID_W-1:0] lk_rsp_id;
  wire [NP*STATUS_W-1:0] lk_rsp_status;
  wire [NP*PA_W-1:0] lk_rsp_pa;
  wire [NP*SIZE_W-1:0] lk_rsp_size;
  wire [NP*MT_W-1:0] lk_rsp_memtype;
  wire [NP*PERM_W-1:0] lk_rsp_perm;
  wire [NP-1:0] lk_rsp_fault_stage;
  wire [NP*2-1:0] lk_rsp_fault_level;
  wire [NP*CAUSE_W-1:0] lk_rsp_fault_cause;
  wire [NP-1:0] lk_rsp_fault_table;
  wire [NP*VA_W-1:0] lk_rsp_fault_gva;
  wire [NP*PA_W-1:0] lk_rsp_fault_ipa;
  reg flush_valid;
  reg [NP-1:0] flush_ports;
  wire [MQ_ENTRIES-1:0] mq_orphan;
  wire mreq_valid;
  reg mreq_ready;
  wire [MREQ_W-1:0] mreq;
  reg notice_valid;
  reg [MQ_ID_W-1:0] notice_mqid;
  reg fill_valid;
  reg [MQ_ID_W-1:0] fill_mqid;
  reg [RREC_W-1:0] fill_rec;
  reg sdn_bc_valid;
  reg [INVD_W-1:0] sdn_bc_desc;
  reg [EPOCH_W-1:0] sdn_bc_epoch;
  reg sdn_bc_first;
  reg sdn_bc_last;
  reg sdn_bc_single;
  wire inv_ack;
  wire old_fill;
  wire ras_valid;
  wire [RASE_W-1:0] ras_event;
  wire [RAS_NUM_W-1:0] ras_num;

  pst_l1tlb #(
      .ENTRIES  (ENTRIES),
      .NUM_PORTS(NP),
      .IS_ITLB  (IS_ITLB)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(CORE_ID[CORE_W-1:0]),
      .csr_ctx(csr_ctx),
      .lk_req_valid(lk_req_valid),
      .lk_req_ready(lk_req_ready),
      .lk_req_id(lk_req_id),
      .lk_req_va(lk_req_va),
      .lk_req_acc(lk_req_acc),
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
      .flush_valid(flush_valid),
      .flush_ports(flush_ports),
      .mq_orphan(mq_orphan),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .notice_valid(notice_valid),
      .notice_mqid(notice_mqid),
      .fill_valid(fill_valid),
      .fill_mqid(fill_mqid),
      .fill_rec(fill_rec),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_desc(sdn_bc_desc),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_first(sdn_bc_first),
      .sdn_bc_last(sdn_bc_last),
      .sdn_bc_single(sdn_bc_single),
      .inv_ack(inv_ack),
      .old_fill(old_fill),
      .ras_valid(ras_valid),
      .ras_event(ras_event),
      .ras_count(ras_num)
  );

  // Reference page tables

  typedef struct {
    bit [1:0] mode;
    bit [15:0] vmid;
    bit [11:0] tagid;
    bit [35:0] root;
    bit [1:0] gsize;
    bit [1:0] size;
    bit global_page;
    bit [35:0] gbase;
    string id;
    longint unsigned idh;
  } page_t;

  typedef struct {
    bit [1:0] status;
    bit [47:0] pa;
    bit [1:0] size;
    bit [2:0] mt;
    bit [3:0] perm;
    bit fstage;
    bit [1:0] flevel;
    bit [3:0] fcause;
    bit ftable;
    bit [47:0] fipa;
    bit [47:0] gva;
  } rsp_t;

  typedef struct {
    bit present;
    bit s2fault;
    bit [3:0] perm;
    bit [2:0] mt;
    bit [35:0] ppn;
    bit s2table;
    bit [1:0] level;
    bit [3:0] s2cause;
    bit [47:0] s2ipa;
  } attr_t;

  int gen_cur[string];
  int gen_done[string];
  int gen_prev[string];
  page_t seen[string];
  bit dirty_map[string];
  int err_sent[string];

  function automatic longint unsigned mix64(longint unsigned x);
    x = x + 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  function automatic bit [35:0] align(bit [35:0] vpn, bit [1:0] size);
    if (size == SIZE_1G) return {vpn[35:18], 18'd0};
    if (size == SIZE_2M) return {vpn[35:9], 9'd0};
    return vpn;
  endfunction

  // Derive the page that holds a VPN in a context
  function automatic page_t page_of(bit [CTX_W-1:0] ctx, bit [35:0] vpn);
    page_t pg;
    longint unsigned h;
    pg.mode = ctx[CTX_MODE_LSB+:MODE_W];
    pg.vmid = ctx[CTX_VMID_LSB+:VMID_W];
    pg.tagid = ctx[CTX_TAGID_LSB+:TAGID_W];
    pg.root = ctx[CTX_S1ROOT_LSB+:PN_W];
    h = mix64({44'd0, pg.mode, pg.vmid} ^ {28'd0, vpn[35:18], 18'd0});
    if (h % 6 == 0) pg.gsize = SIZE_1G;
    else if (mix64(h ^ {37'd0, vpn[35:9]}) % 3 == 0) pg.gsize = SIZE_2M;
    else pg.gsize = SIZE_4K;
    pg.size = pg.gsize;
    if (pg.mode == MODE_NESTED && pg.gsize != SIZE_4K && (mix64(h + 77) % 2 == 0))
      pg.size = pg.gsize - 2'd1;
    pg.gbase = align(vpn, pg.gsize);
    pg.global_page = (mix64(h ^ {28'd0, pg.gbase} ^ 64'h55) % 4 == 0);
    if (pg.global_page)
      pg.id = $sformatf("%0d:%0h:G:%0h:%0d", pg.mode, pg.vmid, pg.gbase, pg.gsize);
    else
      pg.id = $sformatf(
          "%0d:%0h:%0h:%0h:%0h:%0d", pg.mode, pg.vmid, pg.tagid, pg.root, pg.gbase, pg.gsize
      );
    pg.idh = 0;
    for (int i = 0; i < pg.id.len(); i++) pg.idh = mix64(pg.idh ^ longint'(pg.id[i]));
    return pg;
  endfunction

  function automatic attr_t attr_of(page_t pg, bit [35:0] vpn, int gen);
    attr_t a;
    longint unsigned h;
    longint unsigned f;
    h = mix64(pg.idh ^ (longint'(gen) * 64'h1234567));
    a.present = (h % 11 != 0);
    a.perm[PERM_R] = ((h >> 8) % 8 != 0);
    a.perm[PERM_W_BIT] = ((h >> 12) % 3 != 0);
    a.perm[PERM_X] = ((h >> 16) % 2 != 0);
    a.perm[PERM_U] = ((h >> 20) % 3 != 0);
    a.mt = 3'((h >> 24) % 5);
    a.s2fault = (pg.mode == MODE_NESTED) && ((h >> 28) % 13 == 0);
    a.s2table = h[33];
    a.level = h[35:34];
    a.s2cause = h[36] ? CAUSE_PERM_READ : CAUSE_NOT_PRESENT;
    a.s2ipa = h[63:16];
    f = mix64(h ^ {28'd0, align(vpn, pg.size)});
    a.ppn = align(f[35:0], pg.size);
    return a;
  endfunction

  function automatic bit [47:0] make_pa(bit [35:0] ppn, bit [1:0] size, bit [47:0] va);
    if (size == SIZE_1G) return {ppn[35:18], va[29:0]};
    if (size == SIZE_2M) return {ppn[35:9], va[20:0]};
    return {ppn, va[11:0]};
  endfunction

  function automatic string dkey(page_t pg, int gen);
    return $sformatf("%s#%0d", pg.id, gen);
  endfunction

  // Walk result for one access under one table generation
  function automatic rsp_t walk(page_t pg, bit [47:0] va, bit [1:0] acc, bit user, int gen);
    rsp_t  r;
    attr_t a;
    a = attr_of(pg, va[47:12], gen);
    r = '{default: 0};
    r.gva = va;
    r.status = STATUS_FAULT;
    if (!a.present) begin
      r.fcause = CAUSE_NOT_PRESENT;
      r.flevel = a.level;
    end else if (a.s2fault) begin
      r.fstage = STAGE_2;
      r.fcause = a.s2cause;
      r.flevel = a.level;
      r.ftable = a.s2table;
      r.fipa   = a.s2ipa;
      if (!a.s2table) r.fipa[11:0] = va[11:0];
    end else if (user && !a.perm[PERM_U]) begin
      r.fcause = CAUSE_PERM_USER;
      r.flevel = 2'd3;
    end else if (acc == ACC_STORE && !a.perm[PERM_W_BIT]) begin
      r.fcause = CAUSE_PERM_WRITE;
      r.flevel = 2'd3;
    end else if (acc == ACC_FETCH && !a.perm[PERM_X]) begin
      r.fcause = CAUSE_PERM_EXEC;
      r.flevel = 2'd3;
    end else if (acc == ACC_LOAD && !a.perm[PERM_R]) begin
      r.fcause = CAUSE_PERM_READ;
      r.flevel = 2'd3;
    end else begin
      r.status = STATUS_OK;
      r.pa = make_pa(a.ppn, pg.size, va);
      r.size = pg.size;
      r.mt = a.mt;
      r.perm = a.perm;
      r.gva = 0;
    end
    return r;
  endfunction

  function automatic int gen_of(string id);
    return gen_cur.exists(id) ? gen_cur[id] : 0;
  endfunction

  function automatic int done_of(string id);
    return gen_done.exists(id) ? gen_done[id] : 0;
  endfunction

  function automatic int prev_of(string id);
    return gen_prev.exists(id) ? gen_prev[id] : 0;
  endfunction

  // Coverage of a descriptor over a reference page, from the type table
  function automatic bit covers(bit [INVD_W-1:0] d, page_t pg);
    bit [3:0] t;
    bit [35:0] page;
    bit guest;
    bit veq;
    bit teq;
    bit inpg;
    t = d[INVD_TYPE_LSB+:INV_TYPE_W];
    page = d[INVD_PAGE_LSB+:PN_W];
    guest = (pg.mode == MODE_NESTED) || (pg.mode == MODE_S2OFF);
    veq = (d[INVD_VMID_LSB+:VMID_W] == pg.vmid);
    teq = (d[INVD_TAGID_LSB+:TAGID_W] == pg.tagid);
    inpg = (align(page, pg.gsize) == pg.gbase);
    case (t)
      INV_GUEST_VA: return guest && veq && (pg.global_page || teq) && inpg;
      INV_GUEST_PCID: return guest && veq && teq && !pg.global_page;
      INV_GUEST_GLOBAL: return guest && veq;
      INV_GUEST_ALL: return guest && veq && !pg.global_page;
      INV_HOST_VA: return pg.mode == MODE_HOST && (pg.global_page || teq) && inpg;
      INV_HOST_ASID: return pg.mode == MODE_HOST && teq && !pg.global_page;
      INV_S2_IPA: return pg.mode == MODE_NESTED && veq;
      INV_S2_VMID: return guest && veq;
      default: return 0;
    endcase
  endfunction

  // Contexts that a descriptor retires, from the type table
  function automatic bit marks_ref(bit [INVD_W-1:0] d, bit [CTX_W-1:0] c);
    bit guest;
    bit veq;
    bit teq;
    guest = (c[CTX_MODE_LSB+:MODE_W] == MODE_NESTED) || (c[CTX_MODE_LSB+:MODE_W] == MODE_S2OFF);
    veq   = (d[INVD_VMID_LSB+:VMID_W] == c[CTX_VMID_LSB+:VMID_W]);
    teq   = (d[INVD_TAGID_LSB+:TAGID_W] == c[CTX_TAGID_LSB+:TAGID_W]);
    case (d[INVD_TYPE_LSB+:INV_TYPE_W])
      INV_GUEST_PCID: return guest && veq && teq;
      INV_GUEST_GLOBAL, INV_GUEST_ALL, INV_S2_VMID: return guest && veq;
      INV_HOST_ASID: return (c[CTX_MODE_LSB+:MODE_W] == MODE_HOST) && teq;
      default: return 0;
    endcase
  endfunction

  // Contexts and addresses

  bit [CTX_W-1:0] ctx_pool[NCTX];
  bit [35:0] region_pool[3];

  function automatic bit [CTX_W-1:0] mk_ctx(bit [1:0] mode, bit [15:0] vmid, bit [11:0] tagid,
                                            bit [35:0] root, bit [35:0] s2root);
    bit [CTX_W-1:0] c;
    c = 0;
    c[CTX_MODE_LSB+:MODE_W] = mode;
    c[CTX_VMID_LSB+:VMID_W] = vmid;
    c[CTX_TAGID_LSB+:TAGID_W] = tagid;
    c[CTX_S1ROOT_LSB+:PN_W] = root;
    c[CTX_S2ROOT_LSB+:PN_W] = s2root;
    return c;
  endfunction

  initial begin
    ctx_pool[0] = mk_ctx(MODE_HOST, 16'd0, 12'd1, 36'h100, 36'h0);
    ctx_pool[1] = mk_ctx(MODE_HOST, 16'd0, 12'd2, 36'h200, 36'h0);
    ctx_pool[2] = mk_ctx(MODE_NESTED, 16'd5, 12'd1, 36'h300, 36'h900);
    ctx_pool[3] = mk_ctx(MODE_NESTED, 16'd5, 12'd2, 36'h400, 36'h900);
    ctx_pool[4] = mk_ctx(MODE_NESTED, 16'd5, 12'd0, 36'h500, 36'h900);
    ctx_pool[5] = mk_ctx(MODE_NESTED, 16'd5, 12'd0, 36'h600, 36'h900);
    ctx_pool[6] = mk_ctx(MODE_S2OFF, 16'd7, 12'd1, 36'h700, 36'h0);
    ctx_pool[7] = mk_ctx(MODE_NESTED, 16'd6, 12'd1, 36'h300, 36'ha00);
    region_pool[0] = 36'h000040000;
    region_pool[1] = 36'h3ff7c0000;
    region_pool[2] = 36'h0a5500000;
  end

  // Traffic mix, narrowed by the hot test
  int inv_permille = 15;
  int ctx_hold_min = 20;
  int va_spread = 5;

  function automatic bit [47:0] rand_va();
    bit [35:0] vpn;
    vpn = region_pool[$urandom_range(2)];
    vpn[17:9] = 9'($urandom_range(va_spread));
    vpn[8:0] = 9'($urandom_range(va_spread));
    return {vpn, 12'($urandom)};
  endfunction

  // Testbench state

  int cyc = 0;
  int errors = 0;
  int max_cycles = 400000;
  int seed = 1;
  string test_name = "random";
  bit fixed_latency = 0;
  int req_pct = 60;
  int mreq_ready_pct = 80;
  // Cycles per accepted miss request with fixed latency
  int ready_period = 1;
  bit run_random = 0;
  bit inv_enable = 0;
  bit run_checks_random = 0;

  // Outstanding lookups, indexed by port and ID
  bit open_v[NP*16];
  bit [47:0] open_va[NP*16];
  bit [1:0] open_acc[NP*16];
  bit open_user[NP*16];
  bit [CTX_W-1:0] open_ctx[NP*16];
  int open_cyc[NP*16];
  int open_gmin[NP*16];
  int open_fmin[NP*16];
  int open_tag[NP*16];

  // Request presented on each port
  bit pend_v[NP];
  bit [3:0] pend_id[NP];
  bit [47:0] pend_va[NP];
  bit [1:0] pend_acc[NP];
  bit pend_user[NP];
  int pend_tag[NP];

  // Directed requests waiting for a port
  typedef struct {
    bit [47:0] va;
    bit [1:0] acc;
    bit user;
    int tag;
    int bc_off;
    int id;
    int not_before;
  } dreq_t;

  // Descriptor timed against a directed request
  bit force_pending = 0;
  int force_cyc = 0;
  bit [INVD_W-1:0] force_desc;
  dreq_t dq[NP][$];

  // Results by directed tag
  rsp_t res_rsp[int];
  int res_lat[int];
  int res_acc_cyc[int];
  int tag_acc[int];
  int res_cancel[int];

  // Flushes: scheduled ones, random ones, and the model's cancel answers
  int fl_cyc[$];
  bit [NP-1:0] fl_mask[$];
  int flush_permille = 0;
  int cancel_pct = 0;
  bit force_ao = 0;
  int flush_count = 0;
  int cancel_count = 0;
  int cancel_fill_count = 0;
  int reuse_count = 0;
  int orphan_rise_count = 0;
  int orphan_expect_count = 0;
  bit notice_flush_arm = 0;
  int notice_flush_off = 0;
  bit [NP-1:0] notice_flush_mask;
  // Orphan bits the contract demands: due cycle, or due after acceptance
  int orph_due[8];
  bit orph_on_accept[8];
  bit orph_hold[8];
  bit [7:0] orph_prev = '0;
  int orph_rise_cyc[8];
  int orph_fall_cyc[8];
  bit [CTX_W-1:0] mq_key_ctx[8];
  bit [35:0] mq_key_vpn[8];

  // Fills held back by a directed test, released one notice at a time
  bit hold_fills = 0;
  int release_count = 0;
  // Answer-only flag of model results: the request's mark, plus a few at random
  bit model_ao_off = 0;
  int ao_count = 0;
  int marked_mreq_count = 0;
  // Descriptor timed against the next accepted miss request
  bit send_bc_arm = 0;
  int send_bc_off = 0;
  // Reference of the mark: descriptors that retire a context, and the
  // earliest acceptance among the lookups of each miss-queue entry
  int mark_desc_cyc[$];
  bit [INVD_W-1:0] mark_desc[$];
  int entry_acc[8];
  int mark_checks = 0;
  bit [35:0] write_vpn[$];
  int write_cyc[$];
  bit write_pending = 0;
  bit write_must_die = 0;
  string write_what;
  // Descriptor timed against the next released fill, offset from the fill cycle
  bit fill_bc_arm = 0;
  int fill_bc_off = 0;
  int kill_count = 0;
  bit [MREQ_W-1:0] mreq_log[$];
  int mreq_log_cyc[$];
  int fill_log_cyc[$];
  bit [2:0] fill_log_mq[$];

  // Model side: in-flight miss answers
  typedef struct {
    bit [2:0] mqid;
    bit [RREC_W-1:0] rec;
    int due;
    bit [EPOCH_W-1:0] epoch;
    bit is_ok;
    bit is_err;
    string ekey;
  } item_t;
  item_t inflight[$];
  item_t fill_next;
  bit fill_next_v = 0;
  item_t fill_cur;
  bit mq_open[8];
  int mreq_count = 0;
  int mreq_key_count[string];

  // Shootdown driver
  bit [EPOCH_W-1:0] epoch = 0;
  bit [INVD_W-1:0] batch_desc[$];
  int batch_len = 0;
  int batch_pos = 0;
  bit batch_wait_ack = 0;
  int batch_ack_deadline = 0;
  int batches = 0;
  int acks = 0;
  int inv_type_count[8];

  // Counters
  int accepted = 0;
  int answered = 0;
  int ok_count = 0;
  int fault_count = 0;
  int error_count = 0;
  int lat2_count = 0;
  int ras_count = 0;
  int ras_total = 0;
  int drop_count = 0;
  int single_old_accept = 0;
  int cov_replay = 0;
  int cov_drain = 0;
  int cov_fill_replay = 0;
  int cov_notice_block = 0;
  int cov_peer_join = 0;
  int cov_park = 0;
  int cov_mark_join = 0;
  int cov_direct = 0;
  bit direct_due[NP];
  bit [15:0] direct_ids[NP];
  int last_fill_cyc = -1;

  // Answer bound terms, measured, and the lookups they cover
  int bound_h = 0;
  int bound_l2 = 0;
  int mreq_held = 0;
  int mreq_first = 0;
  int pres_cyc[8];
  bit [7:0] pres_v = '0;
  int disturb_cyc = 0;
  int clean_count = 0;
  int clean_lat = 0;
  int clean_lat_cyc = 0;

  // Longest L2 time of the requests first presented from round_start on
  int round_start = 1 << 30;
  int round_l2 = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // Response checks

  function automatic bit same_rsp(rsp_t a, rsp_t b);
    if (a.status != b.status) return 0;
    if (a.status == STATUS_OK)
      return a.pa == b.pa && a.size == b.size && a.mt == b.mt && a.perm == b.perm;
    return a.fstage == b.fstage && a.flevel == b.flevel && a.fcause == b.fcause &&
        a.ftable == b.ftable && a.fipa == b.fipa && a.gva == b.gva;
  endfunction

  function automatic string errkey(bit [CTX_W-1:0] ctx, bit [35:0] vpn, bit [1:0] acc, bit user);
    return $sformatf("%0h|%0h|%0d|%0d", ctx, vpn, acc, user);
  endfunction

  task automatic check_rsp(int p, rsp_t r, int id);
    int k;
    page_t pg;
    rsp_t e;
    bit ok;
    int gm;
    string ek;
    k = p * 16 + id;
    if (!open_v[k]) begin
      fail($sformatf("port %0d response for id %0d that is not open", p, id));
      return;
    end
    if (cyc - open_cyc[k] < 2)
      fail($sformatf("port %0d id %0d answered %0d cycle after acceptance", p, id, cyc - open_cyc[k]
           ));
    open_v[k] = 0;
    answered++;
    if (cyc - open_cyc[k] == 2) lat2_count++;
    // Keep the longest answer of a lookup that met no invalidation, drop or error
    if (disturb_cyc < open_cyc[k]) begin
      clean_count++;
      if (cyc - open_cyc[k] > clean_lat) begin
        clean_lat = cyc - open_cyc[k];
        clean_lat_cyc = cyc;
      end
    end
    pg = page_of(open_ctx[k], open_va[k][47:12]);
    ok = 0;
    gm = -1;
    if (r.status == STATUS_ERROR) begin
      error_count++;
      ek = errkey(open_ctx[k], open_va[k][47:12], open_acc[k], open_user[k]);
      ok = err_sent.exists(ek) && err_sent[ek] >= open_cyc[k] && r.gva == open_va[k] &&
          r.fcause == CAUSE_BUS_ERROR && r.fipa == 0;
    end else begin
      // A fault is delivered whatever its epoch, so one computed before the
      // last completed invalidation can still reach a later request.
      for (
          int g = (r.status == STATUS_FAULT) ? open_fmin[k] : open_gmin[k]; g <= gen_of(pg.id); g++
      ) begin
        e = walk(pg, open_va[k], open_acc[k], open_user[k], g);
        if (same_rsp(e, r)) begin
          ok = 1;
          gm = g;
          break;
        end
      end
      if (r.status == STATUS_OK) ok_count++;
      else fault_count++;
    end
    if (!ok) begin
      e = walk(pg, open_va[k], open_acc[k], open_user[k], gen_of(pg.id));
      fail($sformatf(
           "port %0d id %0d va %0h acc %0d user %0d: got status %0d pa %0h size %0d perm %0h cause %0d ipa %0h, expected status %0d pa %0h size %0d perm %0h cause %0d ipa %0h (gens %0d..%0d)",
           p,
           id,
           open_va[k],
           open_acc[k],
           open_user[k],
           r.status,
           r.pa,
           r.size,
           r.perm,
           r.fcause,
           r.fipa,
           e.status,
           e.pa,
           e.size,
           e.perm,
           e.fcause,
           e.fipa,
           open_gmin[k],
           gen_of(
               pg.id
           )
           ));
    end
    if (ok && r.status == STATUS_OK && open_acc[k] == ACC_STORE && pg.mode == MODE_NESTED) begin
      if (!dirty_map.exists(dkey(pg, gm)))
        fail($sformatf(
             "port %0d id %0d: store to %0h answered before any store walk set D", p, id, open_va[k]
             ));
    end
    if (open_tag[k] >= 0) begin
      res_rsp[open_tag[k]] = r;
      res_lat[open_tag[k]] = cyc - open_cyc[k];
      res_acc_cyc[open_tag[k]] = open_cyc[k];
    end
  endtask

  // Model answer for an accepted miss request
  task automatic model_mreq(bit [MREQ_W-1:0] m);
    bit [CTX_W-1:0] ctx;
    bit [35:0] vpn;
    bit [1:0] acc;
    bit user;
    bit [2:0] mqid;
    page_t pg;
    rsp_t r;
    attr_t a;
    item_t it;
    int g;
    string mk;
    ctx  = m[MREQ_CTX_LSB+:CTX_W];
    vpn  = m[MREQ_VPN_LSB+:PN_W];
    acc  = m[MREQ_ACC_LSB+:ACC_W];
    user = m[MREQ_USER_LSB];
    mqid = m[MREQ_MQID_LSB+:MQ_ID_W];
    mreq_count++;
    mk = $sformatf("%0h|%0h", ctx, vpn);
    mreq_key_count[mk] = mreq_key_count.exists(mk) ? mreq_key_count[mk] + 1 : 1;
    if (m[MREQ_CORE_LSB+:CORE_W] != CORE_ID[CORE_W-1:0]) fail("miss request with wrong core");
    if (IS_ITLB != 0 && acc != ACC_FETCH) fail("ITLB miss request not a fetch");
    if (mq_open[mqid]) fail($sformatf("miss-queue id %0d reused while open", mqid));
    mq_open[mqid] = 1;
    pg = page_of(ctx, vpn);
    if (!seen.exists(pg.id)) seen[pg.id] = pg;
    g = gen_of(pg.id);
    r = walk(pg, {vpn, 12'd0}, acc, user, g);
    a = attr_of(pg, vpn, g);
    it.rec = 0;
    it.is_err = 0;
    it.ekey = "";
    it.mqid = mqid;
    it.epoch = epoch;
    it.rec[RREC_EPOCH_LSB+:EPOCH_W] = epoch;
    if (m[MREQ_MARK_LSB]) marked_mreq_count++;
    if (!model_ao_off && (m[MREQ_MARK_LSB] || force_ao || (!fixed_latency && $urandom_range(
            99
        ) < 2))) begin
      it.rec[RREC_AO_LSB] = 1'b1;
      ao_count++;
    end
    if (!fixed_latency && $urandom_range(99) < 3) begin
      it.rec[RREC_STATUS_LSB+:STATUS_W] = STATUS_ERROR;
      it.rec[RREC_FCAUSE_LSB+:CAUSE_W] = CAUSE_BUS_ERROR;
      it.is_ok = 0;
      it.is_err = 1;
      it.ekey = errkey(ctx, vpn, acc, user);
    end else if (r.status == STATUS_OK) begin
      if (acc == ACC_STORE && pg.mode == MODE_NESTED) dirty_map[dkey(pg, g)] = 1;
      it.is_ok = 1;
      it.rec[RREC_STATUS_LSB+:STATUS_W] = STATUS_OK;
      it.rec[RREC_SIZE_LSB+:SIZE_W] = pg.size;
      it.rec[RREC_GSIZE_LSB+:SIZE_W] = pg.gsize;
      it.rec[RREC_GLOBAL_LSB] = pg.global_page;
      it.rec[RREC_PPN_LSB+:PN_W] = a.ppn;
      it.rec[RREC_PERM_LSB+:PERM_W] = a.perm;
      it.rec[RREC_MT_LSB+:MT_W] = a.mt;
      it.rec[RREC_DIRTY_LSB] = (pg.mode == MODE_NESTED) ? dirty_map.exists(dkey(pg, g)) :
          a.perm[PERM_W_BIT];
    end else begin
      it.is_ok = 0;
      it.rec[RREC_STATUS_LSB+:STATUS_W] = STATUS_FAULT;
      it.rec[RREC_FSTAGE_LSB] = r.fstage;
      it.rec[RREC_FLEVEL_LSB+:2] = r.flevel;
      it.rec[RREC_FCAUSE_LSB+:CAUSE_W] = r.fcause;
      it.rec[RREC_FTABLE_LSB] = r.ftable;
      // A stage-2 fault on the final access carries the page only
      it.rec[RREC_FIPA_LSB+:PA_W] = (r.fstage == STAGE_2 && !r.ftable) ?
          {r.fipa[47:12], 12'h5a5} : r.fipa;
    end
    if (fixed_latency) it.due = cyc + 5;
    else if ($urandom_range(99) < 5) it.due = cyc + 40 + $urandom_range(60);
    else it.due = cyc + 4 + $urandom_range(20);
    inflight.push_back(it);
  endtask

  // Sample at the rising edge

  always @(posedge clk) begin
    rsp_t r;
    if (rst_n) begin
      // Orphan bits: high only between an accepted request and its fill,
      // raised when due, and held until the fill
      for (int e = 0; e < 8; e++) begin
        if (mq_orphan[e] && !orph_prev[e]) begin
          orphan_rise_count++;
          orph_rise_cyc[e] = cyc;
        end
        if (!mq_orphan[e] && orph_prev[e]) orph_fall_cyc[e] = cyc;
        if (mq_orphan[e] && !mq_open[e])
          fail($sformatf("orphan bit of entry %0d high without an accepted, unanswered request", e
               ));
        if (orph_due[e] >= 0 && cyc >= orph_due[e]) begin
          if (!mq_orphan[e])
            fail($sformatf("orphan bit of entry %0d not raised by cycle %0d", e, orph_due[e]));
          orph_due[e]  = -1;
          orph_hold[e] = 1;
        end
        if (orph_hold[e] && !mq_orphan[e])
          fail($sformatf("orphan bit of entry %0d fell before the fill", e));
      end
      orph_prev = mq_orphan;
      if (flush_valid || dut.l1_mq_orph != 0) disturb_cyc = cyc;

      // Shootdown acknowledgments
      if (inv_ack) begin
        acks++;
        if (!batch_wait_ack || batch_pos < batch_len) fail("acknowledgment outside a batch");
        batch_wait_ack = 0;
        foreach (gen_cur[id]) begin
          gen_prev[id] = done_of(id);
          gen_done[id] = gen_cur[id];
        end
      end
      // Responses
      for (int p = 0; p < NP; p++) begin
        if (lk_rsp_valid[p]) begin
          r.status = lk_rsp_status[p*STATUS_W+:STATUS_W];
          r.pa = lk_rsp_pa[p*PA_W+:PA_W];
          r.size = lk_rsp_size[p*SIZE_W+:SIZE_W];
          r.mt = lk_rsp_memtype[p*MT_W+:MT_W];
          r.perm = lk_rsp_perm[p*PERM_W+:PERM_W];
          r.fstage = lk_rsp_fault_stage[p];
          r.flevel = lk_rsp_fault_level[p*2+:2];
          r.fcause = lk_rsp_fault_cause[p*CAUSE_W+:CAUSE_W];
          r.ftable = lk_rsp_fault_table[p];
          r.gva = lk_rsp_fault_gva[p*VA_W+:VA_W];
          r.fipa = lk_rsp_fault_ipa[p*PA_W+:PA_W];
          check_rsp(p, r, lk_rsp_id[p*LK_ID_W+:LK_ID_W]);
        end
      end
      // A flush cancels the open lookups of its ports not answered above
      if (flush_valid) begin
        flush_count++;
        for (int p = 0; p < NP; p++) begin
          if (flush_ports[p]) begin
            for (int id = 0; id < 16; id++) begin
              if (open_v[p*16+id]) begin
                open_v[p*16+id] = 0;
                cancel_count++;
                if (open_tag[p*16+id] >= 0) res_cancel[open_tag[p*16+id]] = cyc;
              end
            end
          end
        end
      end
      // Accepted requests
      for (int p = 0; p < NP; p++) begin
        if (lk_req_valid[p] && lk_req_ready[p]) begin
          int k;
          page_t pg;
          k = p * 16 + lk_req_id[p*LK_ID_W+:LK_ID_W];
          if (open_v[k]) fail("testbench reused an open id");
          open_v[k] = 1;
          open_va[k] = pend_va[p];
          open_acc[k] = pend_acc[p];
          open_user[k] = pend_user[p];
          open_ctx[k] = csr_ctx;
          open_cyc[k] = cyc;
          open_tag[k] = pend_tag[p];
          if (pend_tag[p] >= 0) tag_acc[pend_tag[p]] = cyc;
          pg = page_of(csr_ctx, pend_va[p][47:12]);
          if (!seen.exists(pg.id)) seen[pg.id] = pg;
          open_gmin[k] = done_of(pg.id);
          open_fmin[k] = prev_of(pg.id);
          pend_v[p] = 0;
          accepted++;
        end
      end
      // Time each miss request on mreq and up to its fill
      if (mreq_valid) begin
        if (mreq_held == 0) mreq_first = cyc;
        mreq_held++;
        if (mreq_ready) begin
          if (mreq_held > bound_h) bound_h = mreq_held;
          pres_cyc[mreq[MREQ_MQID_LSB+:MQ_ID_W]] = mreq_first;
          pres_v[mreq[MREQ_MQID_LSB+:MQ_ID_W]] = 1'b1;
          mreq_held = 0;
        end
      end
      if (fill_valid && pres_v[fill_mqid]) begin
        if (cyc - pres_cyc[fill_mqid] > bound_l2) bound_l2 = cyc - pres_cyc[fill_mqid];
        if (pres_cyc[fill_mqid] >= round_start && cyc - pres_cyc[fill_mqid] > round_l2)
          round_l2 = cyc - pres_cyc[fill_mqid];
        pres_v[fill_mqid] = 1'b0;
      end
      if (sdn_bc_valid || dut.l1_fill_drop || ras_valid) disturb_cyc = cyc;
      // Miss requests
      if (mreq_valid && mreq_ready) begin
        model_mreq(mreq);
        mreq_log.push_back(mreq);
        mreq_log_cyc.push_back(cyc);
        mq_key_ctx[mreq[MREQ_MQID_LSB+:MQ_ID_W]] = mreq[MREQ_CTX_LSB+:CTX_W];
        mq_key_vpn[mreq[MREQ_MQID_LSB+:MQ_ID_W]] = mreq[MREQ_VPN_LSB+:PN_W];
        if (orph_on_accept[mreq[MREQ_MQID_LSB+:MQ_ID_W]]) begin
          orph_on_accept[mreq[MREQ_MQID_LSB+:MQ_ID_W]] = 0;
          orph_due[mreq[MREQ_MQID_LSB+:MQ_ID_W]] = cyc + 1;
        end
      end
      // Fills close their miss-queue ID
      if (fill_valid) begin
        last_fill_cyc = cyc;
        fill_log_cyc.push_back(cyc);
        fill_log_mq.push_back(fill_mqid);
        mq_open[fill_mqid] = 0;
        orph_hold[fill_mqid] = 0;
        orph_due[fill_mqid] = -1;
        orph_on_accept[fill_mqid] = 0;
        if (fill_cur.is_err) err_sent[fill_cur.ekey] = cyc;
      end
      // An entry whose key no lookup accepted before the flush still holds
      // is orphaned: by the next cycle, or after its request is taken
      if (flush_valid) begin
        for (int e = 0; e < 8; e++) begin
          bit live;
          bit [CTX_W-1:0] kc;
          bit [35:0] kv;
          bit held;
          held = mreq_valid && !mreq_ready && (mreq[MREQ_MQID_LSB+:MQ_ID_W] == e);
          kc   = held ? mreq[MREQ_CTX_LSB+:CTX_W] : mq_key_ctx[e];
          kv   = held ? mreq[MREQ_VPN_LSB+:PN_W] : mq_key_vpn[e];
          live = 0;
          for (int k = 0; k < NP * 16; k++)
          if (open_v[k] && open_cyc[k] < cyc && open_ctx[k] == kc && open_va[k][47:12] == kv)
            live = 1;
          if (!live && mq_open[e] && orph_due[e] < 0 && !orph_hold[e]) begin
            orph_due[e] = cyc + 1;
            orphan_expect_count++;
          end else if (!live && held) begin
            orph_on_accept[e] = 1;
            orphan_expect_count++;
          end
        end
      end
      // Error events
      if (ras_valid) begin
        ras_count++;
        ras_total += int'(ras_num);
        if (ras_num == 0) fail("error event with a zero count");
        if (ras_event[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_L1_PARITY)
          fail("error event of the wrong class");
        if (ras_event[RASE_CORE_LSB+:CORE_W] != CORE_ID[CORE_W-1:0])
          fail("error event with the wrong core");
      end
      if (dut.l1_fill_drop) drop_count++;
      if (dut.l1_fill_kill_q) kill_count++;

      // A write must not come from a request that a retiring descriptor met,
      // except one of the fill cycle itself, which must kill it
      if (write_pending && write_must_die && !dut.l1_fill_kill_q)
        fail($sformatf("fill written and kept after %s", write_what));
      write_pending = 0;
      if (dut.u_array.fill_we) begin
        bit [CTX_W-1:0] wc;
        write_vpn.push_back(dut.l1_fk_key_q[0+:PN_W]);
        write_cyc.push_back(cyc);
        wc = dut.l1_fk_key_q[PN_W+:CTX_W];
        mark_checks++;
        write_pending  = 1;
        write_must_die = 0;
        foreach (mark_desc[i]) begin
          if (mark_desc_cyc[i] >= entry_acc[dut.l1_fk_idx_q] && marks_ref(mark_desc[i], wc)) begin
            if (mark_desc_cyc[i] < cyc)
              fail($sformatf(
                   "fill of miss-queue entry %0d written after a retiring descriptor at cycle %0d",
                   dut.l1_fk_idx_q,
                   mark_desc_cyc[i]
                   ));
            else begin
              write_must_die = 1;
              write_what = "a retiring descriptor of its own cycle";
            end
          end
        end
      end
      if (sdn_bc_valid) begin
        mark_desc.push_back(sdn_bc_desc);
        mark_desc_cyc.push_back(cyc);
        if (mark_desc.size() > 512) begin
          void'(mark_desc.pop_front());
          void'(mark_desc_cyc.pop_front());
        end
      end
      for (int p = 0; p < NP; p++) begin
        if (dut.l1_to_wait_s2[p]) begin
          int k;
          int idx;
          k   = p * 16 + dut.l1_id_s2[p*LK_ID_W+:LK_ID_W];
          idx = dut.l1_wait_idx_s2[p*MQ_ID_W+:MQ_ID_W];
          if (dut.l1_alloc_s2[p]) entry_acc[idx] = open_cyc[k];
          else if (open_cyc[k] < entry_acc[idx]) entry_acc[idx] = open_cyc[k];
        end
      end
      if (dut.l1_rp_sel != 0) cov_replay++;
      if (dut.u_slots.l1_drain != 0) cov_drain++;
      if (dut.u_slots.l1_fill_replay != 0) cov_fill_replay++;
      if (dut.l1_notice_block != 0) cov_notice_block++;
      if (NP > 1 && dut.l1_peer_s2 != 0 && dut.l1_valid_s2 == {NP{1'b1}}) cov_peer_join++;
      if (dut.u_slots.l1_park_s2 != 0) cov_park++;
      for (int p = 0; p < NP; p++)
      if (dut.l1_to_wait_s2[p] && !dut.l1_alloc_s2[p] && dut.l1_s2_mark[p] &&
            !dut.l1_mq_mark[dut.l1_wait_idx_s2[p*MQ_ID_W+:MQ_ID_W]])
        cov_mark_join++;

      // The first answer of a fill leaves in the next cycle on its port
      for (int p = 0; p < NP; p++) begin
        if (direct_due[p] && !dut.l1_fill_kill_q) begin
          cov_direct++;
          if (!lk_rsp_valid[p] || !direct_ids[p][lk_rsp_id[p*LK_ID_W+:LK_ID_W]])
            fail($sformatf("port %0d: fill answer not sent in the cycle after the fill", p));
        end
        direct_due[p] = 0;
        direct_ids[p] = 0;
        for (int s = 0; s < 8; s++) begin
          if (dut.u_slots.l1_fill_answer[p*8+s] && !(flush_valid && flush_ports[p])) begin
            direct_due[p] = 1;
            direct_ids[p][dut.u_slots.l1_sl_id_q[p*8+s]] = 1'b1;
          end
        end
      end
      for (int k = 0; k < NP * 16; k++) begin
        if (open_v[k] && cyc - open_cyc[k] == 3000) begin
          fail($sformatf("port %0d id %0d open for 3000 cycles", k / 16, k % 16));
          for (int s = 0; s < NP * 8; s++)
          $display(
              "  slot %0d state %0d mq %0d id %0d va %0h",
              s,
              dut.u_slots.l1_sl_state_q[s],
              dut.u_slots.l1_sl_mq_q[s],
              dut.u_slots.l1_sl_id_q[s],
              dut.u_slots.l1_sl_va_q[s]
          );
          for (int m = 0; m < 8; m++)
          $display("  mq %0d state %0d open %0d", m, dut.u_missq.mq_state_q[m], mq_open[m]);
          $display("  inflight %0d fill_next %0d", inflight.size(), fill_next_v);
        end
      end
      if (dut.l1_fill_accept && fill_rec[RREC_EPOCH_LSB+:EPOCH_W] != dut.l1_epoch_q)
        single_old_accept++;
    end
    cyc++;
    if (cyc > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cyc);
      $finish;
    end
  end

  // Trace one port and ID when asked
  int trace_port = -1;
  int trace_id = -1;
  initial begin
    void'($value$plusargs("trace_port=%d", trace_port));
    void'($value$plusargs("trace_id=%d", trace_id));
  end

  always @(posedge clk) begin
    if (rst_n && trace_port >= 0) begin
      int p;
      p = trace_port;
      if (lk_req_valid[p] && lk_req_ready[p] && lk_req_id[p*4+:4] == trace_id)
        $display(
            "TRACE %0d accept va %0h acc %0d user %0d",
            cyc,
            lk_req_va[p*48+:48],
            lk_req_acc[p*2+:2],
            lk_req_user[p]
        );
      if (dut.l1_valid_s2[p] && dut.l1_id_s2[p*4+:4] == trace_id)
        $display(
            "TRACE %0d s2 replay %0d hit %0d kill %0d wait %0d rpl %0d idx %0d slot %0d mqvec %b prev %b peer %b busy %b fill %0d fk %0d frees %0d",
            cyc,
            dut.l1_replay_s2[p],
            dut.l1_hit_s2[p],
            dut.l1_kill_s2[p],
            dut.l1_to_wait_s2[p],
            dut.l1_to_replay_s2[p],
            dut.l1_wait_idx_s2[p*3+:3],
            dut.u_slots.l1_new_slot_s2[p*3+:3],
            dut.l1_mqvec_s2[p*8+:8],
            dut.l1_prev_s2,
            dut.l1_peer_s2,
            dut.l1_mq_busy,
            fill_valid,
            dut.l1_fk_idx_q,
            dut.l1_fill_frees
        );
      for (int s = 0; s < 8; s++) begin
        if (dut.u_slots.l1_sl_id_q[p*8+s] == trace_id && dut.u_slots.l1_sl_state_q[p*8+s] != 0)
          $display(
              "TRACE %0d slot %0d state %0d mq %0d ans %0d rpl %0d",
              cyc,
              s,
              dut.u_slots.l1_sl_state_q[p*8+s],
              dut.u_slots.l1_sl_mq_q[p*8+s],
              dut.u_slots.l1_fill_answer[p*8+s],
              dut.u_slots.l1_fill_replay[p*8+s]
          );
      end
      if (lk_rsp_valid[p] && lk_rsp_id[p*4+:4] == trace_id) $display("TRACE %0d response", cyc);
      if (fill_valid) $display("TRACE %0d fill mq %0d status %0d", cyc, fill_mqid, fill_rec[1:0]);
      if (notice_valid) $display("TRACE %0d notice mq %0d", cyc, notice_mqid);
    end
  end

  // Drive at the falling edge

  function automatic bit id_busy(int p, int id);
    return open_v[p*16+id] || (pend_v[p] && pend_id[p] == id);
  endfunction

  task automatic drive_idle();
    lk_req_valid = '0;
    flush_valid = 0;
    flush_ports = '0;
    notice_valid = 0;
    fill_valid = 0;
    sdn_bc_valid = 0;
    sdn_bc_first = 0;
    sdn_bc_last = 0;
    sdn_bc_single = 0;
    mreq_ready = 0;
  endtask

  bit [INVD_W-1:0] cur_desc;

  task automatic start_batch(int n);
    batch_desc.delete();
    for (int i = 0; i < n; i++) begin
      bit [INVD_W-1:0] d;
      bit [CTX_W-1:0] c;
      bit [3:0] t;
      c = ctx_pool[$urandom_range(NCTX-1)];
      t = 4'($urandom_range(7));
      d = 0;
      d[INVD_TYPE_LSB+:INV_TYPE_W] = t;
      d[INVD_PAGE_LSB+:PN_W] = rand_va() >> 12;
      d[INVD_TAGID_LSB+:TAGID_W] = c[CTX_TAGID_LSB+:TAGID_W];
      d[INVD_VMID_LSB+:VMID_W] = c[CTX_VMID_LSB+:VMID_W];
      batch_desc.push_back(d);
      inv_type_count[t]++;
      // Edit the tables ahead of the invalidation
      foreach (seen[id]) begin
        if (covers(d, seen[id])) gen_cur[id] = gen_of(id) + 1;
      end
    end
    batch_len = n;
    batch_pos = 0;
    batch_wait_ack = 1;
    epoch = epoch + 1'b1;
    batches++;
  endtask

  function automatic bit old_in_flight();
    foreach (inflight[i]) if (inflight[i].epoch != epoch) return 1;
    if (fill_next_v && fill_next.epoch != epoch) return 1;
    return 0;
  endfunction

  int ctx_sel = 2;
  int ctx_hold = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_idle();
    end else begin
      // Model fill, one cycle after its notice
      fill_valid = 0;
      if (fill_next_v) begin
        fill_valid = 1;
        fill_mqid = fill_next.mqid;
        fill_rec = fill_next.rec;
        fill_cur = fill_next;
        fill_next_v = 0;
      end
      // Model notice, sometimes withdrawn
      notice_valid = 0;
      foreach (inflight[i]) begin
        if (hold_fills && release_count == 0) break;
        if (inflight[i].due <= cyc) begin
          if (hold_fills) release_count--;
          notice_valid = 1;
          notice_mqid  = inflight[i].mqid;
          if (fill_bc_arm) begin
            force_pending = 1;
            force_cyc = cyc + 1 + fill_bc_off;
            fill_bc_arm = 0;
          end
          if (!fixed_latency && $urandom_range(99) < 5) begin
            inflight[i].due = cyc + 1 + $urandom_range(6);
          end else begin
            fill_next   = inflight[i];
            fill_next_v = 1;
            inflight.delete(i);
            // Answer an orphan with the cancel status now and then
            if (mq_orphan[fill_next.mqid] && $urandom_range(99) < cancel_pct) begin
              fill_next.rec = 0;
              fill_next.rec[RREC_STATUS_LSB+:STATUS_W] = STATUS_CANCELLED;
              fill_next.rec[RREC_EPOCH_LSB+:EPOCH_W] = fill_next.epoch;
              fill_next.is_ok = 0;
              fill_next.is_err = 0;
              cancel_fill_count++;
            end
            if (notice_flush_arm) begin
              fl_cyc.push_back(cyc + notice_flush_off);
              fl_mask.push_back(notice_flush_mask);
              notice_flush_arm = 0;
            end
          end
          break;
        end
      end
      mreq_ready = fixed_latency ?
          (cyc % ready_period == 0) : ($urandom_range(99) < mreq_ready_pct);
      if (send_bc_arm && mreq_valid && fixed_latency &&
          ((send_bc_off < 0) ? ((cyc + 1) % ready_period == 0) : mreq_ready)) begin
        force_pending = 1;
        force_cyc = cyc + ((send_bc_off < 0) ? 0 : send_bc_off);
        send_bc_arm = 0;
      end

      // Context switches
      if (run_random) begin
        if (ctx_hold == 0) begin
          ctx_sel  = $urandom_range(NCTX - 1);
          ctx_hold = ctx_hold_min + $urandom_range(ctx_hold_min * 10);
        end else ctx_hold--;
        csr_ctx = ctx_pool[ctx_sel];
      end

      // Random flushes, decided ahead of the lookups so that a new lookup can
      // reuse an ID that the flush frees
      if (run_random && flush_permille > 0 && $urandom_range(999) < flush_permille) begin
        fl_cyc.push_back(cyc);
        fl_mask.push_back((NP == 1) ? 1'b1 : NP'($urandom_range((1 << NP) - 1, 1)));
      end
      flush_valid = 0;
      flush_ports = '0;
      foreach (fl_cyc[i]) begin
        if (fl_cyc[i] == cyc) begin
          flush_valid = 1;
          flush_ports = flush_ports | fl_mask[i];
        end
      end

      // Lookup requests
      for (int p = 0; p < NP; p++) begin
        bit forced;
        forced = 0;
        if (!pend_v[p]) begin
          if (dq[p].size() > 0 && dq[p][0].not_before <= cyc) begin
            dreq_t d;
            d = dq[p].pop_front();
            pend_v[p] = 1;
            if (d.id >= 0) begin
              forced = 1;
              pend_id[p] = 4'(d.id);
            end
            pend_va[p]   = d.va;
            pend_acc[p]  = (IS_ITLB != 0) ? ACC_FETCH : d.acc;
            pend_user[p] = d.user;
            pend_tag[p]  = d.tag;
            if (d.bc_off >= 0) begin
              force_pending = 1;
              force_cyc = cyc + d.bc_off;
            end
          end else if (run_random && $urandom_range(99) < req_pct) begin
            pend_v[p] = 1;
            pend_va[p] = rand_va();
            pend_acc[p] = (IS_ITLB != 0) ?
                ACC_FETCH : (($urandom_range(99) < 35) ? ACC_STORE : ACC_LOAD);
            pend_user[p] = ($urandom_range(99) < 50);
            pend_tag[p] = -1;
          end
          if (pend_v[p] && !forced) begin
            int id;
            id = $urandom_range(15);
            for (int t = 0; t < 16 && id_busy(p, id); t++) id = (id + 1) % 16;
            // A flush of the port now frees every open ID
            if (flush_ports[p] && $urandom_range(1)) begin
              for (int t = 0; t < 16; t++) begin
                if (open_v[p*16+t]) begin
                  id = t;
                  reuse_count++;
                  break;
                end
              end
            end
            if (id_busy(p, id) && !(flush_ports[p] && open_v[p*16+id])) pend_v[p] = 0;
            else pend_id[p] = 4'(id);
          end
        end
        lk_req_valid[p] = pend_v[p];
        lk_req_id[p*LK_ID_W+:LK_ID_W] = pend_id[p];
        lk_req_va[p*VA_W+:VA_W] = pend_va[p];
        lk_req_acc[p*ACC_W+:ACC_W] = pend_acc[p];
        lk_req_user[p] = pend_user[p];
      end

      // Retire the flushes driven now
      for (int i = fl_cyc.size() - 1; i >= 0; i--) begin
        if (fl_cyc[i] <= cyc) begin
          fl_cyc.delete(i);
          fl_mask.delete(i);
        end
      end

      // Shootdown broadcast
      sdn_bc_valid  = 0;
      sdn_bc_first  = 0;
      sdn_bc_last   = 0;
      sdn_bc_single = 0;
      if (force_pending && cyc == force_cyc) begin
        force_pending = 0;
        batch_desc.delete();
        batch_desc.push_back(force_desc);
        foreach (seen[id]) if (covers(force_desc, seen[id])) gen_cur[id] = gen_of(id) + 1;
        batch_len = 1;
        batch_pos = 1;
        batch_wait_ack = 1;
        epoch = epoch + 1'b1;
        batches++;
        sdn_bc_valid = 1;
        sdn_bc_desc = force_desc;
        sdn_bc_epoch = epoch;
        sdn_bc_first = 1;
        sdn_bc_last = 1;
        sdn_bc_single = 1;
        batch_ack_deadline = cyc + 3;
      end else if (batch_wait_ack && batch_pos < batch_len) begin
        sdn_bc_valid  = 1;
        sdn_bc_desc   = batch_desc[batch_pos];
        sdn_bc_epoch  = epoch;
        sdn_bc_first  = (batch_pos == 0);
        sdn_bc_last   = (batch_pos == batch_len - 1);
        sdn_bc_single = (batch_len == 1);
        batch_pos++;
        if (batch_pos == batch_len) batch_ack_deadline = cyc + 3;
      end else if (batch_wait_ack && cyc > batch_ack_deadline) begin
        fail("no acknowledgment within two cycles of the last descriptor");
        batch_wait_ack = 0;
      end else if (inv_enable && !batch_wait_ack && !old_in_flight() && $urandom_range(
              999
          ) < inv_permille) begin
        start_batch(1 + (($urandom_range(99) < 50) ? 0 : $urandom_range(2)));
        sdn_bc_valid = 1;
        sdn_bc_desc = batch_desc[0];
        sdn_bc_epoch = epoch;
        sdn_bc_first = 1;
        sdn_bc_last = (batch_len == 1);
        sdn_bc_single = (batch_len == 1);
        batch_pos = 1;
        if (batch_pos == batch_len) batch_ack_deadline = cyc + 3;
      end

    end
  end

  // Helpers for the test sequences

  task automatic clear_state();
    for (int k = 0; k < NP * 16; k++) open_v[k] = 0;
    for (int p = 0; p < NP; p++) begin
      pend_v[p] = 0;
      dq[p].delete();
      direct_due[p] = 0;
    end
    inflight.delete();
    fill_next_v = 0;
    for (int i = 0; i < 8; i++) begin
      mq_open[i] = 0;
      orph_due[i] = -1;
      orph_on_accept[i] = 0;
      orph_hold[i] = 0;
    end
    fl_cyc.delete();
    fl_mask.delete();
    batch_wait_ack = 0;
    batch_len = 0;
    batch_pos = 0;
    epoch = 0;
    foreach (gen_cur[id]) gen_done[id] = gen_cur[id];
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    clear_state();
    mreq_held = 0;
    pres_v = '0;
    disturb_cyc = cyc;
    drive_idle();
    repeat (cycles) begin
      @(posedge clk);
      if (lk_req_ready != '0) fail("ready high in reset");
      if (lk_rsp_valid != '0 || mreq_valid || inv_ack) fail("valid output high in reset");
    end
    @(negedge clk);
    rst_n = 1;
  endtask

  function automatic bit all_quiet();
    for (int k = 0; k < NP * 16; k++) if (open_v[k]) return 0;
    for (int p = 0; p < NP; p++) if (pend_v[p] || dq[p].size() > 0) return 0;
    return !batch_wait_ack;
  endfunction

  task automatic drain(int limit);
    int t0;
    t0 = cyc;
    while (!all_quiet()) begin
      @(posedge clk);
      if (cyc - t0 > limit) begin
        fail("outstanding lookups not answered while draining");
        for (int k = 0; k < NP * 16; k++)
        if (open_v[k])
          $display(
              "  open port %0d id %0d va %0h since %0d", k / 16, k % 16, open_va[k], open_cyc[k]
          );
        return;
      end
    end
  endtask

  int tag_next = 0;

  function automatic int push_req(int p, bit [47:0] va, bit [1:0] acc, bit user);
    dreq_t d;
    d.va = va;
    d.acc = acc;
    d.user = user;
    d.tag = tag_next++;
    d.bc_off = -1;
    d.id = -1;
    d.not_before = 0;
    dq[p].push_back(d);
    return d.tag;
  endfunction

  // Lookup presented from a given cycle on, with a chosen ID
  function automatic int push_at(int p, bit [47:0] va, bit [1:0] acc, bit user, int id, int at);
    dreq_t d;
    d.va = va;
    d.acc = acc;
    d.user = user;
    d.tag = tag_next++;
    d.bc_off = -1;
    d.id = id;
    d.not_before = at;
    dq[p].push_back(d);
    return d.tag;
  endfunction

  task automatic sched_flush(int at, bit [NP-1:0] mask);
    fl_cyc.push_back(at);
    fl_mask.push_back(mask);
  endtask

  // Find a fresh 4 KiB nested page with the wanted attributes
  function automatic bit [47:0] find_page(bit [CTX_W-1:0] ctx, int want, int salt);
    for (int n = 0; n < 100000; n++) begin
      bit [35:0] vpn;
      page_t pg;
      attr_t a;
      vpn = 36'h123400000 + 36'(salt) * 36'h40000 + 36'(n) * 36'h200 + 36'(n % 7);
      pg  = page_of(ctx, vpn);
      a   = attr_of(pg, vpn, gen_of(pg.id));
      if (pg.size != SIZE_4K || !a.present || a.s2fault || !a.perm[PERM_R]) continue;
      if (IS_ITLB != 0 && !a.perm[PERM_X]) continue;
      if (seen.exists(pg.id)) continue;
      if (want == 0 && a.perm[PERM_W_BIT] && a.perm[PERM_U]) return {vpn, 12'h010};
      if (want == 1 && !a.perm[PERM_U]) return {vpn, 12'h020};
      if (want == 2 && a.perm[PERM_U]) return {vpn, 12'h030};
    end
    fail("no page with the wanted attributes");
    return 0;
  endfunction

  task automatic wait_tag(int tag, int limit);
    int t0;
    t0 = cyc;
    while (!res_rsp.exists(
        tag
    )) begin
      @(posedge clk);
      if (cyc - t0 > limit) begin
        fail($sformatf("directed request %0d not answered", tag));
        return;
      end
    end
  endtask

  // Parity injection by hierarchical reference

  // Check the L1 answer bound with the measured H and T_L2
  task automatic check_answer_bound();
    int t_l1;
    int bound;
    t_l1  = (IS_ITLB != 0) ? 61 + 16 * bound_h : 205 + 64 * bound_h + 6 * bound_l2;
    bound = t_l1 + 2 * bound_l2;
    $display(
        "PERF l1_answer_longest_cycles=%0d bound=%0d (H %0d, T_L2 %0d, %0d lookups without invalidation or error)",
        clean_lat, bound, bound_h, bound_l2, clean_count);
    if (clean_lat > bound)
      fail($sformatf(
           "answer at cycle %0d took %0d cycles, over the bound of %0d",
           clean_lat_cyc,
           clean_lat,
           bound
           ));
    if (run_checks_random && clean_count == 0) fail("no lookup without invalidation or error");
  endtask

  int flips = 0;
  int flips_seen = 0;
  int flips_masked = 0;

  // Entry state that a lookup must reject, from the raw array bits
  function automatic bit entry_bad(int idx);
    bit vld;
    bit dup;
    vld = dut.u_array.l1_vld_q[idx];
    dup = dut.u_array.l1_vld_dup_q[idx];
    if (vld != dup) return 1;
    return vld && (^{vld, dut.u_array.l1_tag_q[idx], dut.u_array.l1_data_q[idx],
                      dut.u_array.l1_par_q[idx]});
  endfunction

  task automatic inject_flip();
    int idx;
    int field;
    int bitn;
    int ras_before;
    bit expect_event;
    @(negedge clk);
    disturb_cyc = cyc;
    idx = $urandom_range(ENTRIES - 1);
    field = $urandom_range(4);
    if (!dut.u_array.l1_vld_q[idx] && field < 3) field = 3;
    expect_event = 1;
    case (field)
      0: begin
        bitn = $urandom_range(102);
        dut.u_array.l1_tag_q[idx][bitn] = ~dut.u_array.l1_tag_q[idx][bitn];
      end
      1: begin
        bitn = $urandom_range(47);
        dut.u_array.l1_data_q[idx][bitn] = ~dut.u_array.l1_data_q[idx][bitn];
      end
      2: dut.u_array.l1_par_q[idx] = ~dut.u_array.l1_par_q[idx];
      3: dut.u_array.l1_vld_q[idx] = ~dut.u_array.l1_vld_q[idx];
      default: dut.u_array.l1_vld_dup_q[idx] = ~dut.u_array.l1_vld_dup_q[idx];
    endcase
    flips++;
    ras_before = ras_count;
    // Keep a lookup in stage 1 so the error is found
    for (int t = 0; t < 40 && ras_count == ras_before; t++) begin
      if (!pend_v[0] && dq[0].size() == 0) void'(push_req(0, rand_va(), ACC_LOAD, 0));
      @(posedge clk);
    end
    // A fill or clear that rewrote the entry first repairs it silently
    if (ras_count == ras_before && entry_bad(idx))
      fail($sformatf("flip of entry %0d field %0d raised no event", idx, field));
    else if (ras_count == ras_before) flips_masked++;
    else flips_seen++;
    if (entry_bad(idx)) fail($sformatf("entry %0d still in error after detection", idx));
  endtask

  // Test sequences

  task automatic test_random(bit with_flips, bit with_resets);
    int end_cyc;
    int next_flip;
    int next_reset;
    $display("random traffic: %0d ports, flips %0d, resets %0d", NP, with_flips, with_resets);
    run_checks_random = 1;
    run_random = 1;
    inv_enable = 1;
    end_cyc = cyc + 30000;
    next_flip = cyc + 500;
    next_reset = cyc + 9000;
    while (cyc < end_cyc) begin
      @(posedge clk);
      if (cyc % 5000 == 0)
        $display(
            "cycle %0d: accepted %0d answered %0d misses %0d batches %0d flips %0d",
            cyc,
            accepted,
            answered,
            mreq_count,
            batches,
            flips
        );
      if (with_flips && cyc >= next_flip && !batch_wait_ack) begin
        inv_enable = 0;
        inject_flip();
        inv_enable = 1;
        next_flip  = cyc + 300 + $urandom_range(600);
      end
      if (with_resets && cyc >= next_reset) begin
        $display("cycle %0d: reset under traffic", cyc);
        do_reset(3);
        @(posedge clk);
        if (lk_req_ready != {NP{1'b1}}) fail("ready low in the first cycle after reset");
        next_reset = cyc + 9000;
      end
    end
    run_random = 0;
    inv_enable = 0;
    drain(20000);
  endtask

  task automatic test_directed();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    bit [47:0] vb;
    int t0;
    int t1;
    int hits[$];
    int tb;
    int lat_max;
    int lat_min;
    string mk;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);

    // Load and store to one fresh page in one cycle
    if (NP >= 2) begin
      $display("directed: load and store to one fresh page in one cycle");
      va = find_page(c, 0, 1);
      t0 = push_req(0, va, ACC_LOAD, 0);
      t1 = push_req(1, va + 48'h8, ACC_STORE, 0);
      wait_tag(t0, 200);
      wait_tag(t1, 200);
      if (res_acc_cyc[t0] != res_acc_cyc[t1]) fail("load and store not accepted in one cycle");
      if (res_rsp[t0].status != STATUS_OK || res_rsp[t1].status != STATUS_OK)
        fail("load or store not translated");
      mk = $sformatf("%0h|%0h", c, va[47:12]);
      if (!mreq_key_count.exists(mk) || mreq_key_count[mk] < 2)
        fail("store answered without its own miss request");
      $display("  load latency %0d, store latency %0d, miss requests %0d", res_lat[t0],
               res_lat[t1], mreq_key_count[mk]);
      drain(200);
    end else $display("directed: load and store case needs a data port, not run on this build");

    // Supervisor allocates, user merges on a supervisor-only page
    $display("directed: supervisor and user merged on a supervisor page");
    va = find_page(c, 1, 2);
    t0 = push_req(0, va, ACC_LOAD, 0);
    t1 = push_req(NP - 1, va + 48'h10, ACC_LOAD, 1);
    wait_tag(t0, 200);
    wait_tag(t1, 200);
    if (NP >= 2 && res_acc_cyc[t0] != res_acc_cyc[t1]) fail("requests not accepted in one cycle");
    if (res_rsp[t0].status != STATUS_OK) fail("supervisor request not translated");
    if (res_rsp[t1].status != STATUS_FAULT || res_rsp[t1].fcause != CAUSE_PERM_USER)
      fail("user request not faulted");
    mk = $sformatf("%0h|%0h", c, va[47:12]);
    if (!mreq_key_count.exists(mk) || mreq_key_count[mk] < 2)
      fail("user request answered without its own miss request");
    drain(200);

    // User allocates and faults, supervisor merged behind it
    $display("directed: user fault does not answer a merged supervisor request");
    va = find_page(c, 1, 3);
    t0 = push_req(0, va, ACC_LOAD, 1);
    t1 = push_req(NP - 1, va + 48'h10, ACC_LOAD, 0);
    wait_tag(t0, 200);
    wait_tag(t1, 200);
    if (res_rsp[t0].status != STATUS_FAULT) fail("user request not faulted");
    if (res_rsp[t1].status != STATUS_OK) fail("supervisor request not translated");
    drain(200);

    // Miss latency with an idle port, L2-hit timing
    $display("directed: miss latency with an idle port");
    va = find_page(c, 2, 4);
    t0 = push_req(0, va, ACC_LOAD, 0);
    wait_tag(t0, 200);
    $display("PERF l1_l2hit_fill_latency_idle_cycles=%0d target=9", res_lat[t0]);
    if (res_lat[t0] > 9) fail("L2-hit fill latency above nine cycles with an idle port");
    drain(200);

    // Fill arriving while a hit stream runs on the port
    $display("directed: fill during a hit stream on the same port");
    va = find_page(c, 2, 5);
    vb = find_page(c, 2, 6);
    t0 = push_req(0, va, ACC_LOAD, 0);
    wait_tag(t0, 200);
    drain(200);
    tb = push_req(0, vb, ACC_LOAD, 0);
    hits.delete();
    for (int i = 0; i < 40; i++) hits.push_back(push_req(0, va + 48'(i * 8), ACC_LOAD, 0));
    foreach (hits[i]) wait_tag(hits[i], 400);
    wait_tag(tb, 400);
    lat_max = 0;
    lat_min = 99;
    foreach (hits[i]) begin
      if (res_lat[hits[i]] > lat_max) lat_max = res_lat[hits[i]];
      if (res_lat[hits[i]] < lat_min) lat_min = res_lat[hits[i]];
    end
    $display("PERF l1_hit_latency_cycles_min=%0d max=%0d target=2", lat_min, lat_max);
    $display("PERF l1_l2hit_fill_latency_under_hits_cycles=%0d target=9", res_lat[tb]);
    if (lat_max != 2 || lat_min != 2) fail("hit latency not two cycles during a fill");
    if (res_lat[tb] > 9) fail("L2-hit fill latency above nine cycles under hits");
    drain(400);

    // Hit throughput on every port
    $display("directed: hit throughput");
    hits.delete();
    t0 = cyc;
    for (int i = 0; i < 200; i++) begin
      for (int p = 0; p < NP; p++) hits.push_back(push_req(p, va + 48'(i * 8), ACC_LOAD, 0));
    end
    foreach (hits[i]) wait_tag(hits[i], 2000);
    lat_max = 0;
    foreach (hits[i]) if (res_lat[hits[i]] > lat_max) lat_max = res_lat[hits[i]];
    $display("PERF l1_hit_rate_per_port=%0.3f hits per cycle (%0d hits, %0d ports, %0d cycles)",
             real'(hits.size()) / NP / real'(cyc - t0 - 3), hits.size(), NP, cyc - t0 - 3);
    if (lat_max != 2) fail("hit latency above two cycles in the throughput run");
    if (cyc - t0 - 3 > 200 + 8) fail("hits did not stream one per port per cycle");
    drain(400);
    fixed_latency = 0;
  endtask

  // Two sound entries made to hold one page: multi-hit path
  task automatic test_multihit();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    int t0;
    int src;
    int dst;
    int ras_before;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    $display("directed: multi-hit from a duplicated entry");
    va = find_page(c, 2, 7);
    t0 = push_req(0, va, ACC_LOAD, 0);
    wait_tag(t0, 200);
    drain(200);
    src = -1;
    dst = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (dut.u_array.l1_vld_q[i] && src < 0) src = i;
      else if (!dut.u_array.l1_vld_q[i] && dst < 0) dst = i;
    end
    @(negedge clk);
    dut.u_array.l1_tag_q[dst] = dut.u_array.l1_tag_q[src];
    dut.u_array.l1_data_q[dst] = dut.u_array.l1_data_q[src];
    dut.u_array.l1_par_q[dst] = dut.u_array.l1_par_q[src];
    dut.u_array.l1_vld_q[dst] = 1;
    dut.u_array.l1_vld_dup_q[dst] = 1;
    ras_before = ras_count;
    t0 = push_req(0, va, ACC_LOAD, 0);
    for (int t = 0; t < 20 && ras_count == ras_before; t++) @(posedge clk);
    if (ras_count == ras_before) fail("multi-hit raised no event");
    if (dut.u_array.l1_vld_q[src] || dut.u_array.l1_vld_q[dst])
      fail("multi-hit entries not invalidated");
    wait_tag(t0, 200);
    if (res_lat[t0] == 2) fail("multi-hit answered as a hit");
    drain(200);
    fixed_latency = 0;
  endtask

  // Descriptor arriving while a hit to its page is in flight
  task automatic test_kill();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    int t0;
    dreq_t d;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    for (int off = 0; off < 3; off++) begin
      $display("directed: descriptor %0d cycles after a hit is accepted", off);
      va = find_page(c, 2, 10 + off);
      t0 = push_req(0, va, ACC_LOAD, 0);
      wait_tag(t0, 200);
      drain(200);
      force_desc = 0;
      force_desc[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_VA;
      force_desc[INVD_PAGE_LSB+:PN_W] = va[47:12];
      force_desc[INVD_TAGID_LSB+:TAGID_W] = c[CTX_TAGID_LSB+:TAGID_W];
      force_desc[INVD_VMID_LSB+:VMID_W] = c[CTX_VMID_LSB+:VMID_W];
      d.va = va + 48'h40;
      d.acc = ACC_LOAD;
      d.user = 0;
      d.tag = tag_next++;
      d.bc_off = off;
      d.id = -1;
      d.not_before = 0;
      dq[0].push_back(d);
      wait_tag(d.tag, 200);
      $display("  latency %0d", res_lat[d.tag]);
      if (off < 2 && res_lat[d.tag] == 2) fail("hit returned from an entry cleared after its read");
      if (off == 2 && res_lat[d.tag] != 2) fail("hit read before the descriptor was not returned");
      drain(200);
    end
    fixed_latency = 0;
  endtask

  // Hit on the entry that a fill replaces in the same cycle
  task automatic test_victim_hit();
    bit [CTX_W-1:0] c;
    bit [47:0] resident[$];
    bit [47:0] va;
    bit [47:0] vb;
    int t0;
    int ta;
    int tb;
    int victim;
    int fill_cyc;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);

    // Fill every entry with its own page
    $display("directed: filling %0d entries", ENTRIES);
    for (int i = 0; i < ENTRIES; i++) begin
      va = find_page(c, 2, 20);
      resident.push_back(va);
      t0 = push_req(0, va, ACC_LOAD, 0);
      wait_tag(t0, 200);
      drain(200);
    end
    repeat (4) @(posedge clk);

    // Find the next victim and the page it holds
    victim = -1;
    for (int i = ENTRIES - 1; i >= 0; i--) if (!dut.u_array.l1_used_q[i]) victim = i;
    for (int i = ENTRIES - 1; i >= 0; i--) if (!dut.u_array.l1_vld_q[i]) victim = i;
    if (victim < 0 || !dut.u_array.l1_vld_q[victim]) begin
      fail("array not full with a used flag clear after the fills");
      fixed_latency = 0;
      return;
    end
    va = 0;
    foreach (resident[i])
      if (dut.u_array.l1_tag_q[victim][TAG_VPN_LSB+:PN_W] == resident[i][47:12]) va = resident[i];
    if (va == 0) begin
      fail($sformatf("no known page in victim entry %0d", victim));
      fixed_latency = 0;
      return;
    end
    $display("  victim entry %0d holds va %0h", victim, va);

    // Miss on a new page, then look up the victim page in the fill cycle
    $display("directed: hit on the victim entry in the fill cycle");
    vb = find_page(c, 2, 21);
    tb = push_req(0, vb, ACC_LOAD, 0);
    t0 = cyc;
    while (!fill_next_v) begin
      @(posedge clk);
      if (cyc - t0 > 200) begin
        fail("no notice for the new page");
        fixed_latency = 0;
        return;
      end
    end
    ta = push_req(NP - 1, va + 48'h18, ACC_LOAD, 0);
    repeat (2) @(posedge clk);
    fill_cyc = last_fill_cyc;
    if (dut.u_array.l1_tag_q[victim][TAG_VPN_LSB+:PN_W] != vb[47:12])
      fail($sformatf("fill of va %0h not written over victim entry %0d", vb, victim));
    wait_tag(tb, 200);
    wait_tag(ta, 200);
    $display("  fill cycle %0d, lookup accepted %0d, latency %0d", fill_cyc, res_acc_cyc[ta],
             res_lat[ta]);
    if (res_acc_cyc[ta] != fill_cyc) fail("victim lookup not accepted in the fill cycle");
    if (res_rsp[ta].status != STATUS_OK) fail("victim lookup not translated");
    if (res_lat[ta] == 2) fail("hit returned from an entry written after its read");
    drain(400);
    fixed_latency = 0;
  endtask

  // Lookup address in its own 1 GiB region, so no two share a page
  function automatic bit [47:0] region_va(int n);
    bit [35:0] vpn;
    vpn = 36'h200000000 + 36'(n) * 36'h40000 + 36'd5;
    return {vpn, 12'h040};
  endfunction

  // Entry that holds a page, or -1
  function automatic int entry_of(bit [47:0] va);
    for (int i = 0; i < ENTRIES; i++)
    if (dut.u_array.l1_vld_q[i] && dut.u_array.l1_tag_q[i][TAG_VPN_LSB+:PN_W] == va[47:12])
      return i;
    return -1;
  endfunction

  // Flip one random bit of an entry's tag or data
  task automatic flip_entry(int idx);
    int bitn;
    bitn = $urandom_range(102 + 48);
    if (bitn < 103) dut.u_array.l1_tag_q[idx][bitn] = ~dut.u_array.l1_tag_q[idx][bitn];
    else dut.u_array.l1_data_q[idx][bitn-103] = ~dut.u_array.l1_data_q[idx][bitn-103];
  endtask

  task automatic expect_count(int base, int want, string what);
    repeat (12) @(posedge clk);
    $display("  %s: %0d corrupt entries counted, %0d planted", what, ras_total - base, want);
    if (ras_total - base != want)
      fail($sformatf("%s: counted %0d corrupt entries, expected %0d", what, ras_total - base, want
           ));
  endtask

  // Corrupt entries found together and in consecutive cycles
  task automatic test_errcount();
    bit [CTX_W-1:0] c;
    bit [47:0] pages[$];
    bit [47:0] va;
    int t0;
    int base;
    int look;
    int keep;
    int spare;
    int bad[$];
    int idle[$];
    int tags[$];
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);

    // Fill sixteen entries
    $display("errcount: filling 16 entries");
    for (int i = 0; i < 16; i++) begin
      va = find_page(c, 2, 30);
      pages.push_back(va);
      t0 = push_req(0, va, ACC_LOAD, 0);
      wait_tag(t0, 200);
      drain(200);
    end
    repeat (4) @(posedge clk);
    look = entry_of(pages[0]);
    keep = entry_of(pages[1]);
    if (look < 0 || keep < 0) begin
      fail("first pages not resident");
      return;
    end

    // Five corrupt entries and two broken valid pairs, found by one lookup per port
    $display("errcount: seven corrupt entries found in one cycle on %0d ports", NP);
    base = ras_total;
    for (int i = 0; i < ENTRIES && bad.size() < 5; i++)
      if (dut.u_array.l1_vld_q[i] && i != look && i != keep) bad.push_back(i);
    for (int i = ENTRIES - 1; i >= 0 && idle.size() < 2; i--)
      if (!dut.u_array.l1_vld_q[i]) idle.push_back(i);
    @(negedge clk);
    foreach (bad[i]) flip_entry(bad[i]);
    foreach (idle[i]) dut.u_array.l1_vld_dup_q[idle[i]] = 1'b1;
    tags.delete();
    for (int p = 0; p < NP; p++) tags.push_back(push_req(p, pages[0] + 48'(p * 8), ACC_LOAD, 0));
    foreach (tags[i]) wait_tag(tags[i], 200);
    expect_count(base, 7, "one cycle");
    foreach (bad[i]) if (entry_bad(bad[i])) fail($sformatf("entry %0d still corrupt", bad[i]));
    foreach (idle[i]) if (entry_bad(idle[i])) fail($sformatf("entry %0d still corrupt", idle[i]));
    drain(200);

    // One corrupt entry in each of three consecutive cycles under a hit stream
    $display("errcount: one corrupt entry in each of three consecutive cycles");
    base = ras_total;
    bad.delete();
    for (int i = 0; i < ENTRIES && bad.size() < 3; i++)
      if (dut.u_array.l1_vld_q[i] && i != look && i != keep && !entry_bad(i)) bad.push_back(i);
    if (bad.size() < 3) begin
      fail("fewer than three sound entries left");
      return;
    end
    tags.delete();
    for (int i = 0; i < 30; i++) tags.push_back(push_req(0, pages[0] + 48'(i * 8), ACC_LOAD, 0));
    repeat (6) @(posedge clk);
    foreach (bad[i]) begin
      @(negedge clk);
      if (!lk_req_valid[0] || !lk_req_ready[0]) fail("hit stream not running while flipping");
      flip_entry(bad[i]);
    end
    foreach (tags[i]) wait_tag(tags[i], 400);
    expect_count(base, 3, "consecutive cycles");
    drain(200);

    // A multi-hit seen on every port and a corrupt entry in the same cycle
    $display("errcount: multi-hit on %0d ports together with a corrupt entry", NP);
    base  = ras_total;
    look  = entry_of(pages[1]);
    spare = -1;
    for (int i = 0; i < ENTRIES && spare < 0; i++) if (!dut.u_array.l1_vld_q[i]) spare = i;
    bad.delete();
    for (int i = 0; i < ENTRIES && bad.size() < 1; i++)
      if (dut.u_array.l1_vld_q[i] && i != look && !entry_bad(i)) bad.push_back(i);
    if (look < 0 || spare < 0 || bad.size() < 1) begin
      fail("no entries for the multi-hit case");
      return;
    end
    @(negedge clk);
    dut.u_array.l1_tag_q[spare] = dut.u_array.l1_tag_q[look];
    dut.u_array.l1_data_q[spare] = dut.u_array.l1_data_q[look];
    dut.u_array.l1_par_q[spare] = dut.u_array.l1_par_q[look];
    dut.u_array.l1_vld_q[spare] = 1;
    dut.u_array.l1_vld_dup_q[spare] = 1;
    flip_entry(bad[0]);
    tags.delete();
    for (int p = 0; p < NP; p++) tags.push_back(push_req(p, pages[1] + 48'(p * 8), ACC_LOAD, 0));
    foreach (tags[i]) wait_tag(tags[i], 200);
    expect_count(base, 3, "multi-hit");
    if (dut.u_array.l1_vld_q[look] || dut.u_array.l1_vld_q[spare])
      fail("multi-hit entries not cleared");
    drain(200);
    fixed_latency = 0;
  endtask

  // A supervisor lookup behind user lookups that keep faulting on its page
  task automatic test_classjoin();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    int tu;
    int ts;
    int stream[$];
    int own_sent;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    $display("classjoin: supervisor lookup behind a stream of faulting user lookups");
    va = find_page(c, 1, 40);
    tu = push_req(0, va, ACC_LOAD, 1);
    ts = push_req(NP - 1, va + 48'h10, ACC_LOAD, 0);
    for (int i = 0; i < 40; i++) stream.push_back(push_req(0, va + 48'(8 * i), ACC_LOAD, 1));
    wait_tag(ts, 400);
    wait_tag(tu, 400);
    foreach (stream[i]) wait_tag(stream[i], 800);
    own_sent = 0;
    foreach (mreq_log[i])
      if (mreq_log[i][MREQ_VPN_LSB+:PN_W] == va[47:12] && mreq_log[i][MREQ_USER_LSB] == 1'b0)
        own_sent++;
    $display("  supervisor latency %0d, supervisor miss requests %0d", res_lat[ts], own_sent);
    if (!res_rsp.exists(ts) || res_rsp[ts].status != STATUS_OK)
      fail("supervisor lookup not translated");
    if (own_sent != 1) fail($sformatf("%0d supervisor miss requests, expected 1", own_sent));
    drain(800);
    fixed_latency = 0;
  endtask

  // Freed miss-queue entries go to the oldest waiting miss
  task automatic test_starve();
    bit [CTX_W-1:0] c;
    bit [47:0] vva;
    int held[$];
    int stream[$];
    int victim;
    int t0;
    int log_start;
    int first;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    if (NP < 2) begin
      fail("the starvation case needs two ports");
      return;
    end

    // Fill the miss queue with misses whose fills are held back
    $display("starve: eight misses held in the miss queue");
    hold_fills = 1;
    release_count = 0;
    for (int i = 0; i < 8; i++) held.push_back(push_req(i % 2, region_va(i), ACC_LOAD, 0));
    t0 = cyc;
    while (mreq_count < 8) begin
      @(posedge clk);
      if (cyc - t0 > 200) begin
        fail("eight miss requests not sent");
        hold_fills = 0;
        return;
      end
    end

    // One more miss on the upper port finds no free entry
    vva = region_va(8);
    victim = push_req(1, vva, ACC_LOAD, 0);
    while (pend_v[1] || dq[1].size() > 0) @(posedge clk);
    log_start = mreq_log.size();
    $display("starve: miss accepted at cycle %0d with the miss queue full", cyc);

    // Younger misses keep arriving on the lower port
    for (int i = 0; i < 24; i++) stream.push_back(push_req(0, region_va(9 + i), ACC_LOAD, 0));
    repeat (20) @(posedge clk);

    // Free one entry at a time
    $display("starve: releasing the held fills one at a time");
    for (int r = 0; r < 8; r++) begin
      release_count = 1;
      repeat (16) @(posedge clk);
    end
    first = -1;
    for (int i = log_start; i < mreq_log.size(); i++) begin
      if (mreq_log[i][MREQ_VPN_LSB+:PN_W] == vva[47:12]) begin
        first = i - log_start;
        break;
      end
    end
    $display("  miss requests sent before the waiting miss: %0d", first);
    if (first != 0)
      fail($sformatf("waiting miss was passed by %0d younger miss requests (-1: never sent)", first
           ));
    hold_fills = 0;
    wait_tag(victim, 400);
    foreach (held[i]) wait_tag(held[i], 400);
    foreach (stream[i]) wait_tag(stream[i], 2000);
    drain(2000);
    fixed_latency = 0;
  endtask

  // Send a batch of chosen descriptors through the shootdown driver
  task automatic send_batch(bit [INVD_W-1:0] descs[$]);
    batch_desc = descs;
    foreach (descs[i])
      foreach (seen[id]) if (covers(descs[i], seen[id])) gen_cur[id] = gen_of(id) + 1;
    batch_len = descs.size();
    batch_pos = 0;
    batch_wait_ack = 1;
    epoch = epoch + 1'b1;
    batches++;
    while (batch_wait_ack) @(posedge clk);
  endtask

  // Find a fresh 2 MiB host page that a supervisor load translates
  function automatic bit [47:0] find_2m_page(bit [CTX_W-1:0] ctx, int salt);
    for (int n = 0; n < 100000; n++) begin
      bit [35:0] vpn;
      page_t pg;
      attr_t a;
      vpn = 36'h0c0000000 + 36'(salt) * 36'h100000 + 36'(n) * 36'h200;
      pg  = page_of(ctx, vpn);
      a   = attr_of(pg, vpn, gen_of(pg.id));
      if (pg.size != SIZE_2M || !a.present || !a.perm[PERM_R]) continue;
      if (seen.exists(pg.id)) continue;
      return {vpn, 12'h080};
    end
    fail("no 2 MiB page with the wanted attributes");
    return 0;
  endfunction

  // One lookup parked for a free miss-queue entry behind eight held fills
  // Kind 0 and 2 are undisturbed, kind 1 drops every held fill with a batch
  // of two descriptors, and kind 3 flips the parity bit of the entry that an
  // older parked replay would hit. Returns the cycles from the release of the
  // first held fill to the answer of the parked lookup.
  task automatic free_round_case(int kind, int salt, output int wait_cycles, output int case_l2);
    bit [CTX_W-1:0] c;
    bit [47:0] pages[$];
    bit [47:0] vx;
    bit [47:0] vy;
    bit [INVD_W-1:0] descs[$];
    int held[$];
    int tx;
    int ty;
    int t0;
    int sent;
    int drops;
    int events;
    int idx;
    int release_cyc;
    bit parity_case;
    parity_case = (kind >= 2);
    c = parity_case ? ctx_pool[0] : ctx_pool[2];
    csr_ctx = c;
    repeat (3) @(posedge clk);

    // Eight misses whose fills are held, the first on a 2 MiB page in the parity cases
    hold_fills = 1;
    release_count = 0;
    sent = mreq_count;
    for (int i = 0; i < 8; i++) begin
      if (parity_case && i == 0) pages.push_back(find_2m_page(c, salt));
      else pages.push_back(find_page(c, 2, salt * 16 + i));
      held.push_back(push_req(i % 2, pages[i], ACC_LOAD, 0));
      if (i % 2 == 1)
        while (dq[0].size() > 0 || dq[1].size() > 0 || pend_v[0] || pend_v[1]) @(posedge clk);
    end
    t0 = cyc;
    while (mreq_count < sent + 8) begin
      @(posedge clk);
      if (cyc - t0 > 200) begin
        fail("eight miss requests not sent");
        hold_fills = 0;
        wait_cycles = -1;
        case_l2 = 0;
        return;
      end
    end

    // An older lookup in the next 4 KiB page of the 2 MiB page, then the measured one
    if (parity_case) begin
      vy = pages[0] + 48'h1000;
      ty = push_req(0, vy, ACC_LOAD, 0);
      while (pend_v[0] || dq[0].size() > 0) @(posedge clk);
    end
    vx = find_page(c, 2, salt * 16 + 8);
    tx = push_req(1, vx, ACC_LOAD, 0);
    while (pend_v[1] || dq[1].size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (dut.l1_mq_busy != 8'hff || dut.l1_rp_count != (parity_case ? 2 : 1))
      fail($sformatf(
           "case %0d: miss queue %b and %0d replays before the release",
           kind,
           dut.l1_mq_busy,
           dut.l1_rp_count
           ));

    // A batch of two descriptors of an unused host context, or the same wait without it
    drops = drop_count;
    events = ras_count;
    t0 = cyc;
    if (kind == 1) begin
      for (int i = 0; i < 2; i++) begin
        bit [INVD_W-1:0] d;
        d = 0;
        d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_HOST_VA;
        d[INVD_PAGE_LSB+:PN_W] = 36'h0dead0 + 36'(i);
        d[INVD_TAGID_LSB+:TAGID_W] = 12'h7ff;
        descs.push_back(d);
      end
      send_batch(descs);
    end
    while (cyc < t0 + 12) @(posedge clk);

    // Release the held fills, all of them or, in the parity cases, the first one
    release_cyc = cyc;
    round_start = cyc;
    round_l2 = 0;
    if (parity_case) begin
      release_count = 1;
      t0 = cyc;
      while (!fill_valid) begin
        @(posedge clk);
        if (cyc - t0 > 50) break;
      end
      @(negedge clk);
      idx = entry_of(pages[0]);
      if (idx < 0 || dut.u_array.l1_data_q[idx][37:36] != SIZE_2M)
        fail($sformatf("case %0d: first released fill is not the 2 MiB page", kind));
      else if (kind == 3) dut.u_array.l1_par_q[idx] = ~dut.u_array.l1_par_q[idx];

      // Keep the other seven away for 300 cycles and answer new requests at once
      foreach (inflight[i]) inflight[i].due = cyc + 300;
    end
    hold_fills = 0;

    // Wait for the parked lookup, then for the rest
    wait_tag(tx, 2000);
    wait_cycles = res_acc_cyc[tx] + res_lat[tx] - release_cyc;
    case_l2 = round_l2;
    round_start = 1 << 30;
    if (parity_case) wait_tag(ty, 2000);
    foreach (held[i]) wait_tag(held[i], 2000);
    drain(2000);
    if (kind == 1 && drop_count - drops != 8)
      fail($sformatf("batch case dropped %0d fills, expected 8", drop_count - drops));
    if (kind != 1 && drop_count != drops) fail($sformatf("case %0d dropped a fill", kind));
    if (kind == 3 && ras_count == events) fail("flipped parity bit raised no event");
    if (kind != 3 && ras_count != events) fail($sformatf("case %0d raised an error event", kind));
    $display(
        "  case %0d: parked lookup answered %0d cycles after the release, %0d fills dropped, %0d error events",
        kind, wait_cycles, drop_count - drops, ras_count - events);
  endtask

  // Extra wait of a parked data lookup when held fills are dropped or an older replay hit is masked
  // Each event may add one free-entry round of 9 * T_L2. T_L2 is taken from the
  // requests of the disturbed round itself, which is tighter than the longest
  // L2 time of the test that the held fills set.
  task automatic test_free_round();
    int wait_cycles[6];
    int case_l2[6];
    int added;
    longint allowance;
    string names[6] = '{
        "eight held fills, a parked lookup, no descriptor",
        "eight held fills dropped by a batch of two descriptors",
        "older replay on a 2 MiB entry, no flip",
        "older replay on a 2 MiB entry with a flipped parity bit",
        "as the first case, one miss request accepted every fourth cycle",
        "as the second case, one miss request accepted every fourth cycle"
    };
    string labels[6] = '{"", "batch", "", "parity", "", "batch_backpressure"};
    int events[6] = '{0, 2, 0, 1, 0, 2};
    fixed_latency = 1;
    if (NP < 2) begin
      fail("the free-entry round needs a DTLB with two ports");
      return;
    end
    for (int k = 0; k < 6; k++) begin
      $display("free_round: %s", names[k]);
      ready_period = (k >= 4) ? 4 : 1;
      free_round_case(k % 4, k + 1, wait_cycles[k], case_l2[k]);
      if (wait_cycles[k] < 0) fail($sformatf("case %0d did not finish", k));
    end
    ready_period  = 1;
    fixed_latency = 0;

    // Compare the added waits with the allowance of their events
    for (int k = 1; k < 6; k += 2) begin
      added = wait_cycles[k] - wait_cycles[k-1];
      allowance = events[k] * 9 * longint'(case_l2[k]);
      $display(
          "PERF l1_free_round_%s_added_cycles=%0d allowance=%0d (events %0d, round T_L2 %0d, test H %0d and T_L2 %0d)",
          labels[k], added, allowance, events[k], case_l2[k], bound_h, bound_l2);
      if (added <= 0) fail($sformatf("case %0d did not delay the parked lookup", k));
      if (added > allowance)
        fail($sformatf("case %0d added %0d cycles, allowance %0d", k, added, allowance));
    end
  endtask

  // One held fill with a descriptor timed against it
  // Off is the descriptor's cycle from the fill cycle. Two waiters sit on
  // port 0 (one answered directly, one parked) and one on the last port, and
  // a stream of lookups to the page runs on the last port across the fill,
  // so check_rsp sees every answer around the acknowledgment.
  task automatic fill_desc_case(int off, bit hit_page, int salt);
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    int waiters[$];
    int stream[$];
    int sent;
    int kills;
    int drops;
    int t0;
    int rel_cyc;
    int fill_cyc;
    int first_ans;
    int asked;
    string mk;
    c = ctx_pool[2];
    csr_ctx = c;
    va = find_page(c, 2, salt);
    mk = $sformatf("%0h|%0h", c, va[47:12]);
    $display("fill_desc: %s descriptor %0d cycles after the fill",
             hit_page ? "covering" : "non-covering", off);

    // Park three waiters on one held miss
    hold_fills = 1;
    release_count = 0;
    sent = mreq_count;
    waiters.push_back(push_req(0, va, ACC_LOAD, 0));
    waiters.push_back(push_req(0, va + 48'h40, ACC_LOAD, 0));
    waiters.push_back(push_req(NP - 1, va + 48'h80, ACC_LOAD, 0));
    t0 = cyc;
    while (mreq_count < sent + 1 || pend_v[0] || pend_v[NP-1] || dq[0].size() > 0 ||
           dq[NP-1].size() > 0) begin
      @(posedge clk);
      if (cyc - t0 > 200) begin
        fail("waiters not parked");
        hold_fills = 0;
        return;
      end
    end
    repeat (4) @(posedge clk);

    // Release the fill with the descriptor armed
    force_desc = 0;
    force_desc[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_VA;
    force_desc[INVD_PAGE_LSB+:PN_W] = hit_page ? va[47:12] : va[47:12] ^ 36'h040000;
    force_desc[INVD_TAGID_LSB+:TAGID_W] = c[CTX_TAGID_LSB+:TAGID_W];
    force_desc[INVD_VMID_LSB+:VMID_W] = c[CTX_VMID_LSB+:VMID_W];
    kills = kill_count;
    drops = drop_count;
    fill_bc_off = off;
    fill_bc_arm = 1;
    rel_cyc = cyc;
    release_count = 1;
    hold_fills = 0;
    for (int i = 0; i < 12; i++) stream.push_back(push_req(NP - 1, va + 48'(8 * i), ACC_LOAD, 0));
    while (last_fill_cyc < rel_cyc) @(posedge clk);
    fill_cyc = last_fill_cyc;

    // Collect the answers
    foreach (waiters[i]) wait_tag(waiters[i], 400);
    foreach (stream[i]) wait_tag(stream[i], 400);
    drain(400);
    first_ans = 1 << 30;
    foreach (waiters[i])
      if (res_rsp.exists(waiters[i]) && res_acc_cyc[waiters[i]] + res_lat[waiters[i]] < first_ans)
        first_ans = res_acc_cyc[waiters[i]] + res_lat[waiters[i]];
    asked = mreq_key_count.exists(mk) ? mreq_key_count[mk] : 0;
    $display(
        "  fill at cycle %0d, first waiter answered at %0d, %0d miss requests, %0d kills, %0d drops",
        fill_cyc, first_ans, asked, kill_count - kills, drop_count - drops);

    // A covering descriptor in the fill cycle kills the fill, one cycle
    // earlier drops it by epoch, and either way the page is asked again
    if (hit_page && off <= 0) begin
      if (first_ans <= fill_cyc + 1) fail("waiter answered from a fill its descriptor covers");
      if (asked < 2) fail("page not asked again after a covered fill");
      if (off == 0 && kill_count - kills != 1) fail("covered fill not killed");
      if (off < 0 && drop_count - drops != 1) fail("fill after a covering batch not dropped");
    end else begin
      if (first_ans != fill_cyc + 1) fail("first waiter not answered in the cycle after the fill");
      if (!hit_page && asked != 1)
        fail($sformatf("%0d miss requests for a fill that stands", asked));
      if (kill_count != kills) fail("fill killed by a later or non-covering descriptor");
    end

    // No entry of the page may hold the old translation now
    if (hit_page) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (dut.u_array.l1_vld_q[i] &&
            dut.u_array.l1_tag_q[i][TAG_VPN_LSB+:PN_W] == va[47:12] &&
            dut.u_array.l1_data_q[i][35:0] == attr_of(
                page_of(c, va[47:12]), va[47:12], gen_of(page_of(c, va[47:12]).id) - 1
            ).ppn)
          fail($sformatf("entry %0d still holds the covered translation", i));
      end
    end
  endtask

  task automatic test_fill_desc();
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    fill_desc_case(0, 1, 60);
    fill_desc_case(1, 1, 61);
    fill_desc_case(0, 0, 62);
    fill_desc_case(-1, 1, 63);
    fill_desc_case(2, 1, 64);
    if (kill_count != 1) fail($sformatf("%0d fill kills in the test, expected 1", kill_count));
    fixed_latency = 0;
  endtask

  // Array writes of a page from a given cycle on
  function automatic int writes_since(bit [47:0] va, int since);
    int n;
    n = 0;
    foreach (write_vpn[i]) if (write_vpn[i] == va[47:12] && write_cyc[i] >= since) n++;
    return n;
  endfunction

  // Miss requests of a page from a given cycle on, and how many were marked
  function automatic int sends_since(bit [47:0] va, int since, output int marked);
    int n;
    n = 0;
    marked = 0;
    foreach (mreq_log[i]) begin
      if (mreq_log[i][MREQ_VPN_LSB+:PN_W] == va[47:12] && mreq_log_cyc[i] >= since) begin
        n++;
        if (mreq_log[i][MREQ_MARK_LSB]) marked++;
      end
    end
    return n;
  endfunction

  // Give the held results the current epoch, as a restarted walk would
  task automatic renew_held();
    foreach (inflight[i]) begin
      inflight[i].epoch = epoch;
      inflight[i].rec[RREC_EPOCH_LSB+:EPOCH_W] = epoch;
    end
  endtask

  function automatic bit [INVD_W-1:0] s2_vmid_desc(bit [15:0] vmid);
    bit [INVD_W-1:0] d;
    d = 0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_S2_VMID;
    d[INVD_VMID_LSB+:VMID_W] = vmid;
    return d;
  endfunction

  task automatic wait_sent(int count, int limit, string what);
    int t0;
    t0 = cyc;
    while (mreq_count < count || pend_v[0] || pend_v[NP-1] || dq[0].size() > 0 ||
           dq[NP-1].size() > 0) begin
      @(posedge clk);
      if (cyc - t0 > limit) begin
        fail($sformatf("%s: miss requests not sent", what));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Marks on pending slots, waiting or replaying, and on joined entries
  // The model's results carry no answer-only flag here, and held results are
  // given the current epoch, so only the L1's own marks keep them out.
  task automatic test_mark_slots();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    bit [47:0] pages[$];
    bit [INVD_W-1:0] descs[$];
    int tl;
    int ts;
    int tn;
    int held[$];
    int sent;
    int t_desc;
    int marked;
    int n;
    model_ao_off  = 1;
    fixed_latency = 1;
    if (NP < 2 || IS_ITLB != 0) begin
      fail("the slot mark cases need a DTLB with two ports");
      return;
    end
    repeat (3) @(posedge clk);

    // A store joined to a load's miss replays after the load's clean fill
    $display("mark_slots: store replaying after a load's clean-page fill");
    c = ctx_pool[2];
    csr_ctx = c;
    va = find_page(c, 0, 70);
    hold_fills = 1;
    release_count = 0;
    sent = mreq_count;
    tl = push_req(0, va, ACC_LOAD, 0);
    ts = push_req(1, va + 48'h8, ACC_STORE, 0);
    wait_sent(sent + 1, 200, "load and store");
    if (mreq_count != sent + 1) fail("store did not join the load's miss");
    descs.delete();
    descs.push_back(s2_vmid_desc(c[CTX_VMID_LSB+:VMID_W]));
    send_batch(descs);
    t_desc = cyc;
    renew_held();

    // A later load of the page takes an entry of its own
    tn = push_req(0, va + 48'h10, ACC_LOAD, 0);
    wait_sent(sent + 2, 200, "later load");
    n = sends_since(va, t_desc, marked);
    if (n != 1 || marked != 0)
      fail($sformatf("later load sent %0d requests, %0d marked, expected 1 unmarked", n, marked));

    // The first fill answers the load and is not written. The store fails
    // its check, replays marked and, being of another class than the later
    // entry, sends a marked request of its own. Only the later load's
    // unmarked entry is written.
    release_count = 1;
    repeat (20) @(posedge clk);
    if (!res_rsp.exists(tl)) fail("load not answered by its entry's fill");
    hold_fills = 0;
    wait_tag(ts, 600);
    wait_tag(tn, 600);
    drain(600);
    n = sends_since(va, t_desc, marked);
    $display("  %0d miss requests after the descriptor, %0d marked, %0d array writes", n, marked,
             writes_since(va, t_desc));
    if (n != 2 || marked != 1)
      fail("expected one unmarked and one marked request after the descriptor");
    if (writes_since(va, t_desc) != 1)
      fail("expected exactly the later load's entry to be written");
    if (!res_rsp.exists(ts) || res_rsp[ts].status != STATUS_OK) fail("store not translated");

    // A lookup waiting for a free entry
    $display("mark_slots: lookup waiting for a free miss-queue entry");
    c = ctx_pool[3];
    csr_ctx = c;
    hold_fills = 1;
    release_count = 0;
    sent = mreq_count;
    pages.delete();
    for (int i = 0; i < 9; i++) pages.push_back(find_page(c, 2, 80 + i));
    for (int i = 0; i < 8; i++) begin
      held.push_back(push_req(i % 2, pages[i], ACC_LOAD, 0));
      if (i % 2 == 1)
        while (dq[0].size() > 0 || dq[1].size() > 0 || pend_v[0] || pend_v[1]) @(posedge clk);
    end
    wait_sent(sent + 8, 200, "eight misses");
    held.push_back(push_req(1, pages[8], ACC_LOAD, 0));
    while (pend_v[1] || dq[1].size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (dut.l1_mq_busy != 8'hff || dut.l1_rp_count != 1)
      fail($sformatf(
           "miss queue %b with %0d replays, expected full with one", dut.l1_mq_busy, dut.l1_rp_count
           ));
    descs.delete();
    descs.push_back(s2_vmid_desc(c[CTX_VMID_LSB+:VMID_W]));
    send_batch(descs);
    t_desc = cyc;
    renew_held();
    repeat (2) @(posedge clk);
    if (dut.u_missq.mq_mark_q != 8'hff)
      fail($sformatf("entry marks %b, expected all", dut.u_missq.mq_mark_q));
    for (int k = 0; k < NP * 8; k++)
      if (dut.u_slots.l1_sl_state_q[k] == 3 && !dut.u_slots.l1_sl_mark_q[k])
        fail($sformatf("replaying slot %0d not marked", k));
    hold_fills = 0;
    foreach (held[i]) wait_tag(held[i], 800);
    drain(800);
    foreach (pages[i])
      if (writes_since(pages[i], t_desc) != 0)
        fail($sformatf("page %0d written from a marked request", i));
    n = sends_since(pages[8], t_desc, marked);
    $display("  waiting lookup sent %0d requests, %0d marked", n, marked);
    if (n < 1 || marked != n) fail("waiting lookup sent an unmarked request");
    model_ao_off  = 0;
    fixed_latency = 0;
  endtask

  // A descriptor one cycle before, in and one cycle after a miss request's acceptance
  task automatic test_mark_send();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    int t0;
    int t_start;
    int n;
    int marked;
    int first_mark;
    model_ao_off = 1;
    fixed_latency = 1;
    ready_period = 4;
    c = ctx_pool[4];
    csr_ctx = c;
    repeat (3) @(posedge clk);
    for (int off = -1; off <= 2; off++) begin
      bit retire;
      retire = (off <= 1);
      va = find_page(c, 2, 92 + off);
      force_desc = retire ? s2_vmid_desc(c[CTX_VMID_LSB+:VMID_W]) : s2_vmid_desc(16'h0033);
      $display("mark_send: %s descriptor %0d cycles from the acceptance",
               retire ? "retiring" : "unrelated", retire ? off : 0);
      send_bc_off = retire ? off : 0;
      send_bc_arm = 1;
      t_start = cyc;
      t0 = push_req(0, va, ACC_LOAD, 0);
      wait_tag(t0, 400);
      drain(400);
      n = sends_since(va, t_start, marked);
      first_mark = -1;
      foreach (mreq_log[i])
      if (first_mark < 0 && mreq_log[i][MREQ_VPN_LSB+:PN_W] == va[47:12] && mreq_log_cyc[i] >= t_start)
        first_mark = mreq_log[i][MREQ_MARK_LSB];
      $display("  %0d miss requests, first marked %0d, %0d marked, %0d array writes", n,
               first_mark, marked, writes_since(va, t_start));
      if (send_bc_arm) fail("descriptor not placed");
      if (retire && off <= 0 && first_mark != 1) fail("request left unmarked");
      if (retire && off == 1 && first_mark != 0) fail("request marked by a later descriptor");
      if (retire && marked != n - ((off == 1) ? 1 : 0)) fail("resent request not marked");
      if (retire && writes_since(va, t_start) != 0) fail("page written from a marked entry");
      if (!retire && (marked != 0 || writes_since(va, t_start) != 1))
        fail("unrelated descriptor marked the request or kept its fill out");
    end
    ready_period  = 1;
    model_ao_off  = 0;
    fixed_latency = 0;
  endtask

  // Flush tests

  task automatic wait_done(int tag, int limit);
    int t0;
    t0 = cyc;
    while (!res_rsp.exists(
        tag
    ) && !res_cancel.exists(
        tag
    )) begin
      @(posedge clk);
      if (cyc - t0 > limit) begin
        fail($sformatf("directed request %0d neither answered nor cancelled", tag));
        return;
      end
    end
  endtask

  // Check one lookup against the cancellation rule
  // A lookup accepted in cycle a is cancelled by a flush of its port in
  // cycle t exactly when a < t and it is still unanswered at the end of t.
  task automatic expect_fate(int tag, bit want_cancel, string what);
    if (want_cancel && res_rsp.exists(tag))
      fail($sformatf(
           "%s: answered at cycle %0d, expected cancelled", what, res_acc_cyc[tag] + res_lat[tag]));
    if (want_cancel && !res_cancel.exists(tag)) fail($sformatf("%s: not cancelled", what));
    if (!want_cancel && !res_rsp.exists(tag)) fail($sformatf("%s: not answered", what));
  endtask

  task automatic expect_accept(int tag, int at, string what);
    if (!tag_acc.exists(tag)) fail($sformatf("%s: never accepted", what));
    else if (tag_acc[tag] != at)
      fail($sformatf("%s: accepted at cycle %0d, planned %0d", what, tag_acc[tag], at));
  endtask

  // Miss-queue entry and acceptance cycle of the first miss request of a page since a cycle
  function automatic int first_send(bit [47:0] va, int since, output int at);
    at = -1;
    foreach (mreq_log[i]) begin
      if (mreq_log[i][MREQ_VPN_LSB+:PN_W] == va[47:12] && mreq_log_cyc[i] >= since) begin
        at = mreq_log_cyc[i];
        return int'(mreq_log[i][MREQ_MQID_LSB+:MQ_ID_W]);
      end
    end
    return -1;
  endfunction

  // First fill of a miss-queue entry after a cycle
  function automatic int fill_after(int e, int since);
    foreach (fill_log_cyc[i])
    if (fill_log_mq[i] == e && fill_log_cyc[i] > since) return fill_log_cyc[i];
    return -1;
  endfunction

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
    drain(600);
    repeat (4) @(posedge clk);
  endtask

  // A hit flushed at every offset from its acceptance, with the ID reused
  task automatic test_flush_hit();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    bit [47:0] vb;
    int t0;
    int tl;
    int tn;
    int a;
    int t;
    int r_at;
    int nid;
    bit want;
    bit [NP-1:0] mask;
    string what;
    string how;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    va = find_page(c, 2, 100);
    vb = find_page(c, 2, 101);
    t0 = push_req(0, va, ACC_LOAD, 0);
    wait_tag(t0, 200);
    t0 = push_req(0, vb, ACC_LOAD, 0);
    wait_tag(t0, 200);
    drain(200);
    for (int port = 0; port < NP; port++) begin
      for (int mk = 0; mk < ((NP > 1) ? 3 : 1); mk++) begin
        mask = (mk == 0) ? NP'(1 << port) : (mk == 1) ? NP'(1 << (1 - port)) : '1;
        for (int off = -1; off <= 3; off++) begin
          for (int reuse = 0; reuse < 3; reuse++) begin
            a = cyc + 3;
            t = a + off;
            // A hit is answered in cycle a + 2
            want = mask[port] && (a < t) && (a + 2 > t);
            r_at = t + reuse - 1;
            nid = ((reuse > 0) && (want || a + 2 <= r_at)) ? 5 : 9;
            if (nid != 5) how = "no reuse";
            else if (reuse == 1) how = "ID reused in the flush cycle";
            else how = "ID reused in the next cycle";
            what = $sformatf(
                "hit on port %0d, mask %b, flush %0d cycles after acceptance, %s",
                port,
                mask,
                off,
                how
            );
            $display("flush_hit: %s", what);
            tl = push_at(port, va + 48'(8 * (off + 2)), ACC_LOAD, 0, 5, a);
            // Without reuse the next lookup comes in the flush cycle or later
            tn = push_at(port, vb + 48'h100, ACC_LOAD, 0, nid,
                         (nid == 5) ? r_at : ((t > a) ? t : a + 1));
            sched_flush(t, mask);
            wait_done(tl, 100);
            wait_done(tn, 100);
            settle(2);
            expect_accept(tl, a, what);
            if (nid == 5) expect_accept(tn, r_at, {what, ", reuse"});
            expect_fate(tl, want, what);
            expect_fate(tn, 0, {what, ", next lookup"});
            if (res_rsp.exists(tn) && res_lat[tn] != 2)
              fail($sformatf(
                   "%s: next lookup took %0d cycles, expected a hit in 2", what, res_lat[tn]));
          end
        end
      end
    end
    fixed_latency = 0;
  endtask

  // A miss flushed at every offset up to and after its fill
  // Kind 0 answers the orphan with the cancel status, kind 1 with a
  // translation, kind 2 with an answer-only translation and kind 3 with a
  // fault. Timing follows the L2-hit row of the latency table: miss request
  // in cycle a + 2, notice in a + 7, fill in a + 8 and answer in a + 9.
  task automatic test_flush_miss();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    bit [47:0] vb;
    int t0;
    int tl;
    int tn;
    int tr;
    int tp;
    int a;
    int t;
    int port;
    int e;
    int sent_at;
    int exp_rise;
    int sends;
    int marked;
    int cancels;
    bit want;
    bit user;
    string what;
    string kinds[4] = '{"cancel answer", "translation", "answer-only translation", "fault"};
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    vb = find_page(c, 2, 110);
    t0 = push_req(0, vb, ACC_LOAD, 0);
    wait_tag(t0, 200);
    drain(200);
    for (int off = 0; off <= 10; off++) begin
      for (int kind = 0; kind < 4; kind++) begin
        port = (off + kind) % NP;
        user = (kind == 3);
        va = find_page(c, (kind == 3) ? 1 : 2, 120 + off * 4 + kind);
        cancel_pct = (kind == 0) ? 100 : 0;
        force_ao = (kind == 2);
        a = cyc + 3;
        t = a + off;
        want = (a < t) && (a + 9 > t);
        what = $sformatf(
            "miss on port %0d answered by a %s, flush %0d cycles after acceptance",
            port,
            kinds[kind],
            off
        );
        $display("flush_miss: %s", what);
        cancels = cancel_fill_count;
        tl = push_at(port, va, ACC_LOAD, user, 3, a);
        // Reuse the ID in the flush cycle when the flush cancels the miss
        tn = push_at(port, vb + 48'h200, ACC_LOAD, 0, want ? 3 : 4, want ? t : a + 1);
        // Look the page up again from the flush cycle on, which must not join the orphan
        tp = -1;
        if (kind == 1 && want) tp = push_at(NP - 1 - port, va + 48'h10, ACC_LOAD, 0, 6, t);
        sched_flush(t, NP'(1 << port));
        wait_done(tl, 100);
        wait_done(tn, 100);
        if (tp >= 0) wait_done(tp, 100);
        settle(20);
        force_ao   = 0;
        cancel_pct = 0;
        expect_accept(tl, a, what);
        expect_fate(tl, want, what);
        expect_fate(tn, 0, {what, ", next lookup"});
        if (res_rsp.exists(tn) && res_lat[tn] != 2)
          fail($sformatf("%s: next lookup took %0d cycles, expected 2", what, res_lat[tn]));
        if (!want && res_rsp.exists(tl) && res_lat[tl] != 9)
          fail($sformatf("%s: answered in %0d cycles, expected 9", what, res_lat[tl]));
        if (tp >= 0) begin
          expect_fate(tp, 0, {what, ", lookup of the page from the flush cycle"});
          sends = sends_since(va, a, marked);
          if (tag_acc.exists(tp) && tag_acc[tp] <= a + 6 && sends != 2)
            fail($sformatf(
                 "%s: %0d miss requests, expected one more for the later lookup", what, sends));
        end

        // Orphan bit: up by the cycle after both the flush and the request's
        // acceptance, down in the cycle after the fill
        e = first_send(va, a, sent_at);
        if (e < 0) fail($sformatf("%s: no miss request", what));
        else if (want && t < a + 8) begin
          exp_rise = ((t > sent_at) ? t : sent_at) + 1;
          $display(
              "  entry %0d sent at %0d, orphan bit up at %0d, down at %0d (expected up at %0d)", e,
              sent_at, orph_rise_cyc[e], orph_fall_cyc[e], exp_rise);
          if (orph_rise_cyc[e] != exp_rise)
            fail($sformatf(
                 "%s: orphan bit up at %0d, expected %0d", what, orph_rise_cyc[e], exp_rise));
          if (orph_fall_cyc[e] != fill_after(e, sent_at) + 1)
            fail($sformatf(
                 "%s: orphan bit down at %0d, fill at %0d",
                 what,
                 orph_fall_cyc[e],
                 fill_after(
                     e, sent_at
                 )
                 ));
          // The model answers with the cancel status when the bit is up at the notice
          if (kind == 0 && exp_rise <= a + 7 && cancel_fill_count != cancels + 1)
            fail($sformatf("%s: no cancel answer sent", what));
        end else if (orph_rise_cyc[e] >= a)
          fail($sformatf("%s: orphan bit of entry %0d raised at %0d", what, e, orph_rise_cyc[e]));
        if (dut.l1_mq_busy != 0)
          fail($sformatf("%s: miss queue %b not free", what, dut.l1_mq_busy));

        // Look the page up again: a written translation hits, nothing else does
        tr = push_req(port, va + 48'h8, ACC_LOAD, 0);
        wait_tag(tr, 200);
        drain(200);
        sends = sends_since(va, a, marked);
        $display("  next lookup of the page took %0d cycles, %0d miss requests in all",
                 res_lat[tr], sends);
        if (kind == 1 || (kind == 0 && !want) || (kind == 0 && cancel_fill_count == cancels)) begin
          if (res_lat[tr] != 2) fail($sformatf("%s: written translation does not hit", what));
        end else if (kind == 3) begin
          if (res_lat[tr] == 2) fail($sformatf("%s: page hit after a fault", what));
        end else if (res_lat[tr] == 2)
          fail($sformatf("%s: page hit after a %s", what, kinds[kind]));
        repeat (2) @(posedge clk);
      end
    end
    fixed_latency = 0;
  endtask

  // Replays flushed at every offset
  // Case 0 is a store merged behind a load on a clean page, which fails the
  // dirty check at the load's fill and replays. Case 1 is a miss parked for
  // a free entry behind eight held misses. An undisturbed run of each case
  // gives the store's or parked miss's answer cycle r, and the flush of its
  // port in cycle t must cancel it exactly when a < t < r.
  task automatic flush_replay_case(int kind, int off, int salt, output int r_off,
                                   output int tag_out);
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    bit [47:0] vb;
    bit [47:0] pages[$];
    int held[$];
    int tl;
    int ts;
    int tn;
    int a;
    int t;
    int sent;
    int rel;
    string what;
    c = (kind == 0) ? ctx_pool[2] : ctx_pool[3];
    csr_ctx = c;
    vb = find_page(c, 2, salt + 9);
    tn = push_req(0, vb, ACC_LOAD, 0);
    wait_tag(tn, 200);
    drain(200);
    if (kind == 0) what = "store replay after a clean-page fill";
    else what = "miss parked on a full miss queue";
    what = $sformatf("%s, flush %0d cycles from the reference", what, off);
    if (off > -100) $display("flush_replay: %s", what);
    if (kind == 0) begin
      va = find_page(c, 0, salt);
      a  = cyc + 3;
      tl = push_at(0, va, ACC_LOAD, 0, 1, a);
      ts = push_at(1, va + 48'h8, ACC_STORE, 0, 2, a);
      t  = a + off;
    end else begin
      hold_fills = 1;
      release_count = 0;
      sent = mreq_count;
      for (int i = 0; i < 8; i++) begin
        pages.push_back(find_page(c, 2, salt + i));
        held.push_back(push_req(0, pages[i], ACC_LOAD, 0));
      end
      wait_sent(sent + 8, 200, "eight held misses");
      va  = find_page(c, 2, salt + 8);
      a   = cyc + 3;
      ts  = push_at(1, va, ACC_LOAD, 0, 2, a);
      // Release the first held fill ten cycles after the parked miss
      rel = a + 10;
      t   = a + off;
    end
    if (off > -100) begin
      sched_flush(t, 2'b10);
      // Reuse the store's ID in the flush cycle or the next one
      tn = push_at(1, vb + 48'h40, ACC_LOAD, 0, (a < t) ? 2 : 3, (a < t) ? t + (off % 2) : a + 1);
    end
    if (kind == 1) begin
      while (cyc < rel) @(posedge clk);
      release_count = 1;
      repeat (30) @(posedge clk);
      hold_fills = 0;
      foreach (held[i]) wait_tag(held[i], 400);
    end
    wait_done(ts, 400);
    if (off > -100) wait_done(tn, 400);
    if (kind == 0) wait_done(tl, 400);
    settle(20);
    expect_accept(ts, a, what);
    tag_out = ts;
    r_off   = res_rsp.exists(ts) ? res_acc_cyc[ts] + res_lat[ts] - a : -1;
    if (kind == 0) expect_fate(tl, 0, {what, ", load"});
    if (off > -100) expect_fate(tn, 0, {what, ", next lookup"});
  endtask

  task automatic test_flush_replay();
    int r_off;
    int ts;
    int dummy;
    bit want;
    int cancelled;
    fixed_latency = 1;
    if (NP < 2 || IS_ITLB != 0) begin
      fail("the replay flush cases need a DTLB with two ports");
      return;
    end
    repeat (3) @(posedge clk);
    for (int kind = 0; kind < 2; kind++) begin
      // Undisturbed reference
      flush_replay_case(kind, -100, 200 + kind * 40, r_off, ts);
      $display("flush_replay: case %0d answered %0d cycles after acceptance without a flush", kind,
               r_off);
      if (r_off < 0) begin
        fail("reference case not answered");
        continue;
      end
      cancelled = 0;
      for (int off = 0; off <= r_off + 1; off++) begin
        flush_replay_case(kind, off, 300 + kind * 1000 + off * 12, dummy, ts);
        want = (off > 0) && (off < r_off);
        expect_fate(ts, want, $sformatf("case %0d offset %0d", kind, off));
        if (want) cancelled++;
      end
      $display("PERF l1_flush_replay_case%0d_cancelled=%0d of %0d offsets", kind, cancelled,
               r_off + 2);
    end
    fixed_latency = 0;
  endtask

  // A flush in the notice cycle, the fill cycle and the late fill kill cycle
  // Two waiters sit on port 0 and one on the last port. A covering
  // descriptor in the fill cycle kills the fill in the next cycle when kill
  // is set. The flush masks port 0 only.
  task automatic test_flush_kill();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    int w0;
    int w1;
    int w2;
    int sent;
    int rel;
    int fill_at;
    int kills;
    string what;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    for (int kill = 0; kill < 2; kill++) begin
      for (int off = 0; off <= 2; off++) begin
        what = $sformatf("flush of port 0 %0d cycles after the notice, fill %s", off,
                         kill ? "killed" : "stands");
        $display("flush_kill: %s", what);
        va = find_page(c, 2, 400 + kill * 8 + off);
        hold_fills = 1;
        release_count = 0;
        sent = mreq_count;
        w0 = push_req(0, va, ACC_LOAD, 0);
        w1 = push_req(0, va + 48'h40, ACC_LOAD, 0);
        w2 = push_req(NP - 1, va + 48'h80, ACC_LOAD, 0);
        wait_sent(sent + 1, 200, what);
        kills = kill_count;
        if (kill) begin
          force_desc = 0;
          force_desc[INVD_TYPE_LSB+:INV_TYPE_W] = INV_GUEST_VA;
          force_desc[INVD_PAGE_LSB+:PN_W] = va[47:12];
          force_desc[INVD_TAGID_LSB+:TAGID_W] = c[CTX_TAGID_LSB+:TAGID_W];
          force_desc[INVD_VMID_LSB+:VMID_W] = c[CTX_VMID_LSB+:VMID_W];
          fill_bc_off = 0;
          fill_bc_arm = 1;
        end
        notice_flush_off = off;
        notice_flush_mask = NP'(1);
        notice_flush_arm = 1;
        rel = cyc;
        release_count = 1;
        hold_fills = 0;
        while (last_fill_cyc < rel) @(posedge clk);
        fill_at = last_fill_cyc;
        wait_done(w0, 400);
        wait_done(w1, 400);
        wait_done(w2, 400);
        settle(10);
        if (kill && kill_count != kills + 1) fail($sformatf("%s: fill not killed", what));
        // Only a direct answer of a standing fill, sent in the cycle after
        // the fill, is out by the end of a flush in that cycle
        begin
          int port0[$];
          int got;
          port0 = '{w0, w1};
          if (NP == 1) port0.push_back(w2);
          else expect_fate(w2, 0, {what, ", waiter on the other port"});
          got = 0;
          foreach (port0[i]) begin
            if (res_rsp.exists(port0[i])) got++;
            else expect_fate(port0[i], 1, {what, ", waiter on port 0"});
          end
          if (got != ((off == 2 && !kill) ? 1 : 0))
            fail($sformatf("%s: %0d waiters on port 0 answered", what, got));
        end
        $display("  fill at %0d, flush at %0d, answered %0d %0d %0d", fill_at, fill_at - 1 + off,
                 res_rsp.exists(w0), res_rsp.exists(w1), res_rsp.exists(w2));
        if (dut.l1_mq_busy != 0)
          fail($sformatf("%s: miss queue %b not free", what, dut.l1_mq_busy));
      end
    end
    fixed_latency = 0;
  endtask

  // Masks, an idle port, an empty mask, consecutive flushes and orphans in send state
  task automatic test_flush_masks();
    bit [CTX_W-1:0] c;
    bit [47:0] va;
    bit [47:0] vb;
    bit [47:0] vc;
    bit [47:0] vd;
    int ta;
    int tb;
    int tc;
    int a;
    int sends;
    int marked;
    string what;
    c = ctx_pool[2];
    csr_ctx = c;
    fixed_latency = 1;
    repeat (3) @(posedge clk);
    vb = find_page(c, 2, 500);
    tb = push_req(0, vb, ACC_LOAD, 0);
    wait_tag(tb, 200);
    drain(200);

    // Misses on every port, flushed together while they wait
    what = "misses on every port flushed together";
    $display("flush_masks: %s", what);
    a  = cyc + 3;
    ta = push_at(0, find_page(c, 2, 501), ACC_LOAD, 0, 1, a);
    tc = push_at(NP - 1, find_page(c, 2, 502), ACC_LOAD, 0, 2, a + 1);
    sched_flush(a + 4, '1);
    wait_done(ta, 100);
    wait_done(tc, 100);
    settle(20);
    expect_fate(ta, 1, what);
    expect_fate(tc, 1, what);
    if (dut.l1_mq_busy != 0) fail($sformatf("%s: miss queue %b not free", what, dut.l1_mq_busy));

    // A flush of an idle port, and a flush with an empty mask
    for (int k = 0; k < ((NP > 1) ? 2 : 1); k++) begin
      if (k == 0) what = "flush with an empty mask";
      else what = "flush of the idle port";
      $display("flush_masks: %s", what);
      va = find_page(c, 2, 503 + k);
      a  = cyc + 3;
      ta = push_at(0, va, ACC_LOAD, 0, 1, a);
      for (int i = 1; i < 10; i++) sched_flush(a + i, (k == 0) ? '0 : NP'(2));
      wait_done(ta, 100);
      settle(4);
      expect_fate(ta, 0, what);
      if (res_rsp.exists(ta) && res_lat[ta] != 9)
        fail($sformatf("%s: miss took %0d cycles, expected 9", what, res_lat[ta]));
      for (int e = 0; e < 8; e++)
      if (orph_rise_cyc[e] >= a) fail($sformatf("%s: orphan bit of entry %0d rose", what, e));
    end

    // Flushes in consecutive cycles over a stream of hits
    what = "flushes in two consecutive cycles";
    $display("flush_masks: %s", what);
    a  = cyc + 3;
    ta = push_at(0, vb + 48'h10, ACC_LOAD, 0, 1, a);
    tb = push_at(0, vb + 48'h20, ACC_LOAD, 0, 2, a + 1);
    tc = push_at(0, vb + 48'h30, ACC_LOAD, 0, 1, a + 2);
    sched_flush(a + 1, NP'(1));
    sched_flush(a + 2, NP'(1));
    wait_done(ta, 100);
    wait_done(tb, 100);
    wait_done(tc, 100);
    settle(4);
    expect_accept(ta, a, what);
    expect_accept(tb, a + 1, what);
    expect_accept(tc, a + 2, what);
    expect_fate(ta, 1, {what, ", lookup before the first"});
    expect_fate(tb, 1, {what, ", lookup in the first"});
    expect_fate(tc, 0, {what, ", lookup in the second"});

    // Orphans whose requests wait behind a slow miss request port
    what = "three misses behind a slow miss request port, flushed";
    $display("flush_masks: %s", what);
    ready_period = 16;
    while (cyc % 16 != 5) @(posedge clk);
    a  = cyc + 3;
    va = find_page(c, 2, 510);
    vc = find_page(c, 2, 511);
    ta = push_at(0, va, ACC_LOAD, 0, 1, a);
    tb = push_at(0, vc, ACC_LOAD, 0, 2, a + 1);
    vd = find_page(c, 2, 512);
    tc = push_at(0, vd, ACC_LOAD, 0, 3, a + 2);
    sched_flush(a + 5, NP'(1));
    wait_done(ta, 100);
    wait_done(tb, 100);
    wait_done(tc, 100);
    repeat (60) @(posedge clk);
    settle(4);
    ready_period = 1;
    expect_fate(ta, 1, what);
    expect_fate(tb, 1, what);
    expect_fate(tc, 1, what);
    sends = sends_since(va, a, marked) + sends_since(vc, a, marked) + sends_since(vd, a, marked);
    $display("  %0d of the three miss requests sent", sends);
    if (sends < 1) fail($sformatf("%s: the request on mreq was withdrawn", what));
    if (dut.l1_mq_busy != 0) fail($sformatf("%s: miss queue %b not free", what, dut.l1_mq_busy));
    fixed_latency = 0;
  endtask

  // Random traffic with flushes and cancel answers
  task automatic test_flush_random();
    flush_permille = 12;
    cancel_pct = 50;
    test_random(0, 0);
    flush_permille = 0;
    cancel_pct = 0;
    $display(
        "PERF l1_flush_random flushes=%0d cancelled=%0d cancel_answers=%0d orphan_rises=%0d expected_orphans=%0d reused_ids=%0d",
        flush_count, cancel_count, cancel_fill_count, orphan_rise_count, orphan_expect_count,
        reuse_count);
    if (flush_count == 0 || cancel_count == 0 || cancel_fill_count == 0 || orphan_rise_count == 0 ||
        reuse_count == 0 || orphan_expect_count == 0)
      fail("flush paths not reached");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("tb_l1tlb: test %s seed %0d entries %0d ports %0d", test_name, seed, ENTRIES, NP);
    csr_ctx = ctx_pool[2];
    lk_req_id = '0;
    lk_req_va = '0;
    lk_req_acc = '0;
    lk_req_user = '0;
    fill_mqid = 0;
    fill_rec = 0;
    notice_mqid = 0;
    sdn_bc_desc = 0;
    sdn_bc_epoch = 0;
    drive_idle();
    do_reset(4);
    @(posedge clk);
    if (lk_req_ready != {NP{1'b1}}) fail("ready low in the first cycle after reset");

    case (test_name)
      "random": test_random(0, 0);
      "random_faults": test_random(1, 1);
      "random_hot": begin
        inv_permille = 3;
        ctx_hold_min = 300;
        va_spread = 3;
        req_pct = 90;
        test_random(0, 0);
      end
      "directed": test_directed();
      "multihit": test_multihit();
      "kill": test_kill();
      "victim_hit": test_victim_hit();
      "errcount": test_errcount();
      "starve": test_starve();
      "classjoin": test_classjoin();
      "free_round": test_free_round();
      "fill_desc": test_fill_desc();
      "mark_slots": test_mark_slots();
      "mark_send": test_mark_send();
      "flush_hit": test_flush_hit();
      "flush_miss": test_flush_miss();
      "flush_replay": test_flush_replay();
      "flush_kill": test_flush_kill();
      "flush_masks": test_flush_masks();
      "flush_random": test_flush_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("accepted %0d answered %0d ok %0d faults %0d errors %0d misses %0d", accepted,
             answered, ok_count, fault_count, error_count, mreq_count);
    $display(
        "batches %0d acks %0d drops %0d old fills kept %0d flips %0d found %0d rewritten %0d events %0d",
        batches, acks, drop_count, single_old_accept, flips, flips_seen, flips_masked, ras_count);
    $display(
        "marked miss requests %0d answer-only fills %0d fill kills %0d writes checked %0d marked joins of unmarked entries %0d",
        marked_mreq_count, ao_count, kill_count, mark_checks, cov_mark_join);
    $display(
        "flushes %0d cancelled lookups %0d cancel answers %0d orphan rises %0d orphans expected %0d reused ids %0d",
        flush_count, cancel_count, cancel_fill_count, orphan_rise_count, orphan_expect_count,
        reuse_count);
    $display("invalidation types: %0d %0d %0d %0d %0d %0d %0d %0d", inv_type_count[0],
             inv_type_count[1], inv_type_count[2], inv_type_count[3], inv_type_count[4],
             inv_type_count[5], inv_type_count[6], inv_type_count[7]);
    $display(
        "coverage: replays %0d drains %0d fill replays %0d notice blocks %0d peer merges %0d parked replay hits %0d direct fill answers %0d",
        cov_replay, cov_drain, cov_fill_replay, cov_notice_block, cov_peer_join, cov_park,
        cov_direct);
    if (run_checks_random) begin
      $display("PERF l1_random_two_cycle_fraction=%0.3f (%s)", real'(lat2_count) / answered,
               test_name);
      if (drop_count == 0 || single_old_accept == 0) fail("epoch rule paths not reached");
      if (cov_replay == 0 || cov_drain == 0 || cov_fill_replay == 0 || cov_notice_block == 0)
        fail("miss paths not reached");
      if (error_count == 0 || fault_count == 0) fail("no fault or error answered");
      for (int t = 0; t < 8; t++) if (inv_type_count[t] == 0) fail("invalidation type not sent");
    end
    check_answer_bound();
    if (accepted == 0 || answered == 0) fail("no traffic");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
