// Walk context control

module pst_walk_ctl (
    clk,
    rst_n,
    wreq_valid,
    wreq_ready,
    wreq_grant,
    alloc_take,
    alloc_mark,
    stale_match,
    mark_match,
    cancel_match,
    rec_ok,
    rec_error,
    s1lk_valid,
    s1lk_sel,
    s1_take,
    s2lk_valid,
    s2lk_sel,
    s2_take,
    rd_valid,
    rd_ready,
    rd_ctx,
    rd_load,
    rd_sel,
    rd_rsp_valid,
    rd_rsp_ctx,
    rd_take,
    ad_valid,
    ad_ready,
    ad_ctx,
    ad_load,
    ad_sel,
    ad_item,
    ad_grant_take,
    ad_rsp_valid,
    ad_rsp_ctx,
    ad_rsp_status,
    ad_rsp_take,
    cancel_valid,
    cancel_ctx,
    tmo_take,
    csr_walk_timeout,
    eng_ctx,
    eng_nocache,
    eng_ga_need,
    eng_dneed,
    step_take,
    nx_phase,
    nx_restart,
    nx_ras_valid,
    gd_we,
    gd_idx,
    gd_aneed,
    dneed_we,
    dneed_val,
    af_we,
    af_idx,
    af_need,
    s2r_we,
    s2r_idx,
    s2r_fill,
    s2wcf_we,
    s2wcf_idx,
    s1f_we,
    done_valid,
    done_sel,
    done_ras_valid,
    s1f_valid,
    s1f_sel,
    s2wcf_valid,
    s2wcf_sel,
    s2wcf_slot,
    ntf_valid,
    ntf_sel,
    ntf_slot,
    stale,
    mark,
    cancel
);

  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"

  localparam PH_W = 4;
  localparam [PH_W-1:0] PH_IDLE = 4'd0;
  localparam [PH_W-1:0] PH_S1LK = 4'd1;
  localparam [PH_W-1:0] PH_S1WAIT = 4'd2;
  localparam [PH_W-1:0] PH_S2LK = 4'd3;
  localparam [PH_W-1:0] PH_S2WAIT = 4'd4;
  localparam [PH_W-1:0] PH_RDREQ = 4'd5;
  localparam [PH_W-1:0] PH_RDWAIT = 4'd6;
  localparam [PH_W-1:0] PH_STEP = 4'd7;
  localparam [PH_W-1:0] PH_STEPPING = 4'd8;
  localparam [PH_W-1:0] PH_ADREQ = 4'd9;
  localparam [PH_W-1:0] PH_ADWAIT = 4'd10;
  localparam [PH_W-1:0] PH_DONE = 4'd11;
  localparam [PH_W-1:0] PH_FILL = 4'd12;
  localparam NSLOT = 5;
  localparam ITEM_W = 4;
  localparam [ITEM_W-1:0] ITEM_A0 = 4'd5;
  localparam [ITEM_W-1:0] ITEM_D = 4'd9;

  input clk;
  input rst_n;
  input [NUM_SLICES-1:0] wreq_valid;
  output [NUM_SLICES-1:0] wreq_ready;
  output [NUM_SLICES-1:0] wreq_grant;
  output [NUM_WALKERS-1:0] alloc_take;
  input alloc_mark;
  input [NUM_WALKERS-1:0] stale_match;
  input [NUM_WALKERS-1:0] mark_match;
  input [NUM_WALKERS-1:0] cancel_match;
  input [NUM_WALKERS-1:0] rec_ok;
  input [NUM_WALKERS-1:0] rec_error;
  output s1lk_valid;
  output [WCTX_W-1:0] s1lk_sel;
  output [NUM_WALKERS-1:0] s1_take;
  output s2lk_valid;
  output [WCTX_W-1:0] s2lk_sel;
  output [NUM_WALKERS-1:0] s2_take;
  output rd_valid;
  input rd_ready;
  output [WCTX_W-1:0] rd_ctx;
  output rd_load;
  output [WCTX_W-1:0] rd_sel;
  input rd_rsp_valid;
  input [WCTX_W-1:0] rd_rsp_ctx;
  output [NUM_WALKERS-1:0] rd_take;
  output ad_valid;
  input ad_ready;
  output [WCTX_W-1:0] ad_ctx;
  output ad_load;
  output [WCTX_W-1:0] ad_sel;
  output reg [ITEM_W-1:0] ad_item;
  output [NUM_WALKERS-1:0] ad_grant_take;
  input ad_rsp_valid;
  input [WCTX_W-1:0] ad_rsp_ctx;
  input [AD_ST_W-1:0] ad_rsp_status;
  output [NUM_WALKERS-1:0] ad_rsp_take;
  output cancel_valid;
  output [WCTX_W-1:0] cancel_ctx;
  output [NUM_WALKERS-1:0] tmo_take;
  input [CSR_TIMEOUT_W-1:0] csr_walk_timeout;
  output [WCTX_W-1:0] eng_ctx;
  output eng_nocache;
  output [3:0] eng_ga_need;
  output eng_dneed;
  output [NUM_WALKERS-1:0] step_take;
  input [PH_W-1:0] nx_phase;
  input nx_restart;
  input nx_ras_valid;
  input gd_we;
  input [1:0] gd_idx;
  input gd_aneed;
  input dneed_we;
  input dneed_val;
  input af_we;
  input [2:0] af_idx;
  input af_need;
  input s2r_we;
  input [2:0] s2r_idx;
  input s2r_fill;
  input s2wcf_we;
  input [2:0] s2wcf_idx;
  input s1f_we;
  output done_valid;
  output [WCTX_W-1:0] done_sel;
  output done_ras_valid;
  output s1f_valid;
  output [WCTX_W-1:0] s1f_sel;
  output s2wcf_valid;
  output [WCTX_W-1:0] s2wcf_sel;
  output reg [2:0] s2wcf_slot;
  output ntf_valid;
  output [WCTX_W-1:0] ntf_sel;
  output reg [2:0] ntf_slot;
  output [NUM_WALKERS-1:0] stale;
  output [NUM_WALKERS-1:0] mark;
  output [NUM_WALKERS-1:0] cancel;

  integer ctx_dec;
  integer item_idx;
  integer ctx_done;
  integer ctx_fill;
  integer slot_idx;
  integer ctx_tmo;
  integer ctx_ctl;

  // Index of a one-hot vector
  function automatic [WCTX_W-1:0] walk_index;
    input [NUM_WALKERS-1:0] onehot;
    integer n;
    begin
      walk_index = {WCTX_W{1'b0}};
      for (n = 0; n < NUM_WALKERS; n = n + 1) begin
        if (onehot[n]) walk_index = walk_index | n[WCTX_W-1:0];
      end
    end
  endfunction

  // Control state of each context
  reg [PH_W-1:0] w_phase[0:NUM_WALKERS-1];
  reg [NUM_WALKERS-1:0] w_stale;
  reg [NUM_WALKERS-1:0] w_mark;
  reg [NUM_WALKERS-1:0] w_cancel;
  reg [NUM_WALKERS-1:0] w_nocache;
  reg [CSR_TIMEOUT_W-1:0] w_timer[0:NUM_WALKERS-1];
  reg [NUM_WALKERS-1:0] w_expired;
  reg [3:0] w_ga_need[0:NUM_WALKERS-1];
  reg [NUM_WALKERS-1:0] w_dneed;
  reg [NSLOT-1:0] w_af_need[0:NUM_WALKERS-1];
  reg [NSLOT-1:0] w_s2r_fill[0:NUM_WALKERS-1];
  reg [NSLOT-1:0] w_s2wcf_v[0:NUM_WALKERS-1];
  reg [NUM_WALKERS-1:0] w_s1f_v;
  reg [NUM_WALKERS-1:0] w_ras_v;
  reg [ITEM_W-1:0] w_ad_item[0:NUM_WALKERS-1];

  // Shared registers
  reg walk_en;
  reg s1lk_v_q;
  reg [WCTX_W-1:0] s1lk_ctx_q;
  reg [PWC_LAT-1:0] s1p_v;
  reg [PWC_LAT*WCTX_W-1:0] s1p_ctx;
  reg s2lk_v_q;
  reg [WCTX_W-1:0] s2lk_ctx_q;
  reg [PWC_LAT-1:0] s2p_v;
  reg [PWC_LAT*WCTX_W-1:0] s2p_ctx;
  reg rd_v_q;
  reg [WCTX_W-1:0] rd_ctx_q;
  reg ad_v_q;
  reg [WCTX_W-1:0] ad_ctx_q;
  reg [WCTX_W-1:0] eng_ctx_q;
  reg done_cancel_last;

  // Phase decode
  reg [NUM_WALKERS-1:0] ph_idle;
  reg [NUM_WALKERS-1:0] ph_s1lk;
  reg [NUM_WALKERS-1:0] ph_s2lk;
  reg [NUM_WALKERS-1:0] ph_rdreq;
  reg [NUM_WALKERS-1:0] ph_rdwait;
  reg [NUM_WALKERS-1:0] ph_step;
  reg [NUM_WALKERS-1:0] ph_adreq;
  reg [NUM_WALKERS-1:0] ph_adwait;
  reg [NUM_WALKERS-1:0] ph_done;
  reg [NUM_WALKERS-1:0] ph_fill;
  reg [NUM_WALKERS-1:0] upd_any;
  reg [NUM_WALKERS-1:0] stale_hit;
  reg [NUM_WALKERS-1:0] cancel_now;
  reg [1:0] w_ad_off[0:NUM_WALKERS-1];

  always @* begin
    for (ctx_dec = 0; ctx_dec < NUM_WALKERS; ctx_dec = ctx_dec + 1) begin
      ph_idle[ctx_dec] = (w_phase[ctx_dec] == PH_IDLE);
      ph_s1lk[ctx_dec] = (w_phase[ctx_dec] == PH_S1LK);
      ph_s2lk[ctx_dec] = (w_phase[ctx_dec] == PH_S2LK);
      ph_rdreq[ctx_dec] = (w_phase[ctx_dec] == PH_RDREQ);
      ph_rdwait[ctx_dec] = (w_phase[ctx_dec] == PH_RDWAIT);
      ph_step[ctx_dec] = (w_phase[ctx_dec] == PH_STEP);
      ph_adreq[ctx_dec] = (w_phase[ctx_dec] == PH_ADREQ);
      ph_adwait[ctx_dec] = (w_phase[ctx_dec] == PH_ADWAIT);
      ph_done[ctx_dec] = (w_phase[ctx_dec] == PH_DONE);
      ph_fill[ctx_dec] = (w_phase[ctx_dec] == PH_FILL);
      w_ad_off[ctx_dec] = w_ad_item[ctx_dec][1:0] - ITEM_A0[1:0];
      upd_any[ctx_dec] = (|w_af_need[ctx_dec]) || (|w_ga_need[ctx_dec]) || w_dneed[ctx_dec];
      stale_hit[ctx_dec] = stale_match[ctx_dec] && !ph_idle[ctx_dec];
      cancel_now[ctx_dec] = w_cancel[ctx_dec] ||
          (cancel_match[ctx_dec] && !ph_idle[ctx_dec] && !ph_fill[ctx_dec]);
    end
  end

  // Accept walk requests, one per cycle
  wire wreq_any;
  wire walk_free = |ph_idle;
  wire wreq_fire = walk_en && walk_free && wreq_any;
  wire [NUM_WALKERS-1:0] alloc_onehot = ph_idle & (~ph_idle + {{(NUM_WALKERS - 1) {1'b0}}, 1'b1});

  pst_walk_arb #(
      .N(NUM_SLICES)
  ) u_wreq_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wreq_valid),
      .accept(wreq_fire),
      .grant(wreq_grant),
      .any(wreq_any)
  );

  assign wreq_ready = (walk_en && walk_free) ? wreq_grant : {NUM_SLICES{1'b0}};
  assign alloc_take = wreq_fire ? alloc_onehot : {NUM_WALKERS{1'b0}};

  // Stage-1 walk-cache lookups
  wire [NUM_WALKERS-1:0] s1lk_grant;
  wire s1lk_any;
  assign s1lk_sel = walk_index(s1lk_grant);

  // Drop a lookup granted in the cycle its context sees the cancel
  wire s1lk_issue = s1lk_any && !(|(s1lk_grant & cancel_now));
  wire s2lk_issue = |(ph_s2lk & ~cancel_now);

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_s1lk_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ph_s1lk & ~w_cancel),
      .accept(1'b1),
      .grant(s1lk_grant),
      .any(s1lk_any)
  );

  // Stage-2 lookups
  // At most one context is ever in S2LK, because only the step engine sends a
  // context there, one per cycle, and it leaves in the next cycle. The lookup
  // therefore needs no arbiter.
  assign s2lk_sel = walk_index(ph_s2lk);

  // Memory reads
  wire [NUM_WALKERS-1:0] rd_grant;
  wire rd_any;
  wire rd_fire = rd_load && rd_any;
  wire rd_issue = rd_any && !(|(rd_grant & cancel_now));

  assign rd_load = !rd_v_q || rd_ready;
  assign rd_sel  = walk_index(rd_grant);

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ph_rdreq & ~w_expired & ~w_cancel),
      .accept(rd_load),
      .grant(rd_grant),
      .any(rd_any)
  );

  // Step engine slots
  // The granted context spends exactly the next cycle in STEPPING, and that
  // phase alone marks the engine's work. The arbiter's any output is left open.
  wire [NUM_WALKERS-1:0] eng_grant;
  wire [WCTX_W-1:0] eng_sel = walk_index(eng_grant);

  /* verilator lint_off PINCONNECTEMPTY */
  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_eng_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ph_step & ~w_cancel),
      .accept(1'b1),
      .grant(eng_grant),
      .any()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Update hand-over
  wire [NUM_WALKERS-1:0] ad_grant;
  wire ad_any;
  wire ad_fire = ad_load && ad_any;
  wire ad_issue = ad_any && !(|(ad_grant & cancel_now));

  assign ad_load = !ad_v_q || ad_ready;
  assign ad_sel = walk_index(ad_grant);
  assign ad_grant_take = ad_fire ? ad_grant : {NUM_WALKERS{1'b0}};

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_ad_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ph_adreq & upd_any & ~w_stale & ~w_expired & ~w_cancel),
      .accept(ad_load),
      .grant(ad_grant),
      .any(ad_any)
  );

  // Pick the next update of the granted context
  always @* begin
    ad_item = ITEM_D;
    for (item_idx = NSLOT + 3; item_idx >= NSLOT; item_idx = item_idx - 1) begin
      if (w_ga_need[ad_sel][item_idx-NSLOT]) ad_item = item_idx[ITEM_W-1:0];
    end
    for (item_idx = NSLOT - 1; item_idx >= 0; item_idx = item_idx - 1) begin
      if (w_af_need[ad_sel][item_idx]) ad_item = item_idx[ITEM_W-1:0];
    end
  end

  // Results to the slices
  // No translation leaves in the cycle that a descriptor of its walk arrives.
  // The match gates the granted result after the arbiter instead of the
  // requests before it, to keep the broadcast port off the arbiter and the
  // result mux, and the other contexts then wait one cycle.
  // Cancelled results go first, and no descriptor holds them back. After a
  // cancelled result the others go first for one cycle, so a stream of
  // cancels cannot starve a finished walk.
  reg [NUM_WALKERS-1:0] done_req;
  reg [NUM_WALKERS-1:0] done_cancel_req;
  reg [NUM_WALKERS-1:0] done_restart;

  always @* begin
    for (ctx_done = 0; ctx_done < NUM_WALKERS; ctx_done = ctx_done + 1) begin
      done_req[ctx_done] = ph_done[ctx_done] && !w_cancel[ctx_done] &&
          (rec_error[ctx_done] || !w_stale[ctx_done]);
      done_cancel_req[ctx_done] = ph_done[ctx_done] && w_cancel[ctx_done];
      done_restart[ctx_done] = ph_done[ctx_done] && w_stale[ctx_done] && !rec_error[ctx_done] &&
          !cancel_now[ctx_done];
    end
  end

  wire [NUM_WALKERS-1:0] done_grant;
  wire done_any;
  wire done_hit = |(done_grant & stale_hit & ~rec_error & ~w_cancel);
  wire [NUM_WALKERS-1:0] done_take = done_valid ? done_grant : {NUM_WALKERS{1'b0}};
  wire done_cancel_first = (|done_cancel_req) && !(done_cancel_last && (|done_req));
  wire [NUM_WALKERS-1:0] done_pick = done_cancel_first ? done_cancel_req : done_req;

  assign done_valid = done_any && !done_hit;
  assign done_sel = walk_index(done_grant);
  assign done_ras_valid = w_ras_v[done_sel];

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(done_pick),
      .accept(1'b1),
      .grant(done_grant),
      .any(done_any)
  );

  // Walk-cache fills, with the broadcast match after the arbiters as above
  // A context in the fill phase is never stale. It enters only when neither
  // its flag nor a match is set, and it leaves on a match. Contexts enter one
  // per cycle and send their S1WC fill in their first fill cycle, which leaves
  // that fill a single requester and no arbiter.
  reg [NUM_WALKERS-1:0] s1f_req;
  reg [NUM_WALKERS-1:0] s2wcf_req;
  reg [NUM_WALKERS-1:0] ntf_req;

  always @* begin
    for (ctx_fill = 0; ctx_fill < NUM_WALKERS; ctx_fill = ctx_fill + 1) begin
      s1f_req[ctx_fill]   = ph_fill[ctx_fill] && w_s1f_v[ctx_fill];
      s2wcf_req[ctx_fill] = ph_fill[ctx_fill] && (|w_s2wcf_v[ctx_fill]);
      ntf_req[ctx_fill]   = ph_fill[ctx_fill] && (|w_s2r_fill[ctx_fill]);
    end
  end

  wire [NUM_WALKERS-1:0] s2wcf_grant;
  wire [NUM_WALKERS-1:0] ntf_grant;
  wire s2wcf_any;
  wire ntf_any;

  assign s1f_valid = |(s1f_req & ~stale_hit);
  assign s2wcf_valid = s2wcf_any && !(|(s2wcf_grant & stale_hit));
  assign ntf_valid = ntf_any && !(|(ntf_grant & stale_hit));

  assign s1f_sel = walk_index(s1f_req);
  assign s2wcf_sel = walk_index(s2wcf_grant);
  assign ntf_sel = walk_index(ntf_grant);

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_s2wcf_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(s2wcf_req),
      .accept(1'b1),
      .grant(s2wcf_grant),
      .any(s2wcf_any)
  );

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_ntf_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ntf_req),
      .accept(1'b1),
      .grant(ntf_grant),
      .any(ntf_any)
  );

  // Lowest pending slot of the granted contexts
  always @* begin
    s2wcf_slot = 3'd0;
    ntf_slot   = 3'd0;
    for (slot_idx = NSLOT - 1; slot_idx >= 0; slot_idx = slot_idx - 1) begin
      if (w_s2wcf_v[s2wcf_sel][slot_idx]) s2wcf_slot = slot_idx[2:0];
      if (w_s2r_fill[ntf_sel][slot_idx]) ntf_slot = slot_idx[2:0];
    end
  end

  // Walk timeout, one expiry per cycle
  // An expired context requests no further read or update, and it ends while
  // it waits for one, whether or not the memory port has accepted it. A read
  // or update still held in this unit is withdrawn.
  // A cancelled context that has a read or update outstanding shares the
  // cancel port with the expiries and goes ahead of them.
  reg [NUM_WALKERS-1:0] tmo_req;
  reg [NUM_WALKERS-1:0] tmo_limit;
  reg [NUM_WALKERS-1:0] drop_req;
  reg [NUM_WALKERS-1:0] mem_wait;

  always @* begin
    for (ctx_tmo = 0; ctx_tmo < NUM_WALKERS; ctx_tmo = ctx_tmo + 1) begin
      tmo_limit[ctx_tmo] = (csr_walk_timeout != {CSR_TIMEOUT_W{1'b0}}) &&
          (w_timer[ctx_tmo] >= csr_walk_timeout);
      mem_wait[ctx_tmo] =
          (ph_rdwait[ctx_tmo] && !(rd_rsp_valid && rd_rsp_ctx == ctx_tmo[WCTX_W-1:0])) ||
          (ph_adwait[ctx_tmo] && !(ad_rsp_valid && ad_rsp_ctx == ctx_tmo[WCTX_W-1:0]));
      tmo_req[ctx_tmo] = w_expired[ctx_tmo] && (ph_rdreq[ctx_tmo] ||
          (ph_adreq[ctx_tmo] && upd_any[ctx_tmo] && !w_stale[ctx_tmo]) || mem_wait[ctx_tmo]);
      drop_req[ctx_tmo] = w_cancel[ctx_tmo] && mem_wait[ctx_tmo];
    end
  end

  wire [NUM_WALKERS-1:0] tmo_onehot;
  wire tmo_any;
  wire [WCTX_W-1:0] tmo_sel = walk_index(tmo_onehot);

  pst_walk_arb #(
      .N(NUM_WALKERS)
  ) u_tmo_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req((|drop_req) ? drop_req : tmo_req),
      .accept(1'b1),
      .grant(tmo_onehot),
      .any(tmo_any)
  );

  assign cancel_valid = tmo_any && (ph_rdwait[tmo_sel] || ph_adwait[tmo_sel]);
  assign cancel_ctx = tmo_sel;
  assign tmo_take = tmo_onehot;
  wire rd_withdraw = cancel_valid && rd_v_q && (rd_ctx_q == tmo_sel);
  wire ad_withdraw = cancel_valid && ad_v_q && (ad_ctx_q == tmo_sel);

  // Withdraw a held read or update in the cycle its context sees the cancel
  // Neither port has seen it, so it needs no cancel_valid, and the valid
  // falls in the next cycle unless the port takes it in this one.
  wire rd_drop = rd_v_q && cancel_now[rd_ctx_q];
  wire ad_drop = ad_v_q && cancel_now[ad_ctx_q];

  // Lookup response owners
  // A context waits in S1WAIT or S2WAIT until its own answer, so an answer
  // always finds its owner waiting.
  wire s1_rsp_v = s1p_v[PWC_LAT-1];
  wire [WCTX_W-1:0] s1_rsp_ctx = s1p_ctx[(PWC_LAT-1)*WCTX_W+:WCTX_W];
  wire s2_rsp_v = s2p_v[PWC_LAT-1];
  wire [WCTX_W-1:0] s2_rsp_ctx = s2p_ctx[(PWC_LAT-1)*WCTX_W+:WCTX_W];

  // Capture strobes for the context data
  reg [NUM_WALKERS-1:0] s1_take_c;
  reg [NUM_WALKERS-1:0] s2_take_c;
  reg [NUM_WALKERS-1:0] rd_take_c;
  reg [NUM_WALKERS-1:0] ad_rsp_take_c;
  reg [NUM_WALKERS-1:0] step_take_c;

  always @* begin
    for (ctx_dec = 0; ctx_dec < NUM_WALKERS; ctx_dec = ctx_dec + 1) begin
      s1_take_c[ctx_dec] = s1_rsp_v && (s1_rsp_ctx == ctx_dec[WCTX_W-1:0]);
      s2_take_c[ctx_dec] = s2_rsp_v && (s2_rsp_ctx == ctx_dec[WCTX_W-1:0]);
      rd_take_c[ctx_dec] = ph_rdwait[ctx_dec] && rd_rsp_valid &&
          (rd_rsp_ctx == ctx_dec[WCTX_W-1:0]);
      ad_rsp_take_c[ctx_dec] = ph_adwait[ctx_dec] && ad_rsp_valid &&
          (ad_rsp_ctx == ctx_dec[WCTX_W-1:0]);
      step_take_c[ctx_dec] = (w_phase[ctx_dec] == PH_STEPPING);
    end
  end

  assign s1_take = s1_take_c;
  assign s2_take = s2_take_c;
  assign rd_take = rd_take_c;
  assign ad_rsp_take = ad_rsp_take_c;
  assign step_take = step_take_c;

  // Start a new or restarted walk from its first lookup
  task automatic restart_walk;
    input [WCTX_W-1:0] ctx;
    begin
      w_phase[ctx] <= PH_S1LK;
      w_ga_need[ctx] <= 4'd0;
      w_dneed[ctx] <= 1'b0;
      w_af_need[ctx] <= {NSLOT{1'b0}};
      w_s2r_fill[ctx] <= {NSLOT{1'b0}};
      w_s2wcf_v[ctx] <= {NSLOT{1'b0}};
      w_s1f_v[ctx] <= 1'b0;
    end
  endtask

  // Context control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ctx_ctl = 0; ctx_ctl < NUM_WALKERS; ctx_ctl = ctx_ctl + 1) begin
        w_phase[ctx_ctl] <= PH_IDLE;
        w_timer[ctx_ctl] <= {CSR_TIMEOUT_W{1'b0}};
        w_ga_need[ctx_ctl] <= 4'd0;
        w_af_need[ctx_ctl] <= {NSLOT{1'b0}};
        w_s2r_fill[ctx_ctl] <= {NSLOT{1'b0}};
        w_s2wcf_v[ctx_ctl] <= {NSLOT{1'b0}};
        w_ad_item[ctx_ctl] <= ITEM_D;
      end
      w_expired <= {NUM_WALKERS{1'b0}};
      w_stale   <= {NUM_WALKERS{1'b0}};
      w_mark    <= {NUM_WALKERS{1'b0}};
      w_cancel  <= {NUM_WALKERS{1'b0}};
      w_nocache <= {NUM_WALKERS{1'b0}};
      w_dneed   <= {NUM_WALKERS{1'b0}};
      w_s1f_v   <= {NUM_WALKERS{1'b0}};
      w_ras_v   <= {NUM_WALKERS{1'b0}};
    end else begin
      for (ctx_ctl = 0; ctx_ctl < NUM_WALKERS; ctx_ctl = ctx_ctl + 1) begin
        // Count the walk time
        if (!ph_idle[ctx_ctl] && !ph_fill[ctx_ctl] && (w_timer[ctx_ctl] != {CSR_TIMEOUT_W{1'b1}})) begin
          w_timer[ctx_ctl] <= w_timer[ctx_ctl] + 1'b1;
        end
        w_expired[ctx_ctl] <= tmo_limit[ctx_ctl];

        // Record the update in flight
        if (ad_fire && ad_grant[ctx_ctl]) w_ad_item[ctx_ctl] <= ad_item;

        case (w_phase[ctx_ctl])
          PH_IDLE: begin
            if (wreq_fire && alloc_onehot[ctx_ctl]) begin
              restart_walk(ctx_ctl[WCTX_W-1:0]);
              w_timer[ctx_ctl]   <= {CSR_TIMEOUT_W{1'b0}};
              w_expired[ctx_ctl] <= 1'b0;
              w_nocache[ctx_ctl] <= 1'b0;
              w_ras_v[ctx_ctl]   <= 1'b0;
            end
          end
          PH_S1LK: begin
            if (cancel_now[ctx_ctl]) w_phase[ctx_ctl] <= PH_DONE;
            else if (s1lk_grant[ctx_ctl]) w_phase[ctx_ctl] <= PH_S1WAIT;
          end
          PH_S1WAIT: begin
            if (s1_take_c[ctx_ctl]) w_phase[ctx_ctl] <= cancel_now[ctx_ctl] ? PH_DONE : PH_STEP;
          end
          PH_S2LK: w_phase[ctx_ctl] <= cancel_now[ctx_ctl] ? PH_DONE : PH_S2WAIT;
          PH_S2WAIT: begin
            if (s2_take_c[ctx_ctl]) w_phase[ctx_ctl] <= cancel_now[ctx_ctl] ? PH_DONE : PH_STEP;
          end
          PH_RDREQ: begin
            if (cancel_now[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end else if (tmo_onehot[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
              w_ras_v[ctx_ctl] <= 1'b1;
            end else if (rd_fire && rd_grant[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_RDWAIT;
            end
          end
          PH_RDWAIT: begin
            if (rd_rsp_valid && rd_rsp_ctx == ctx_ctl[WCTX_W-1:0]) begin
              w_phase[ctx_ctl] <= cancel_now[ctx_ctl] ? PH_DONE : PH_STEP;
            end else if (tmo_onehot[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
              w_ras_v[ctx_ctl] <= 1'b1;
            end else if (rd_drop && !rd_ready && rd_ctx_q == ctx_ctl[WCTX_W-1:0]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end
          end
          PH_STEP: begin
            if (cancel_now[ctx_ctl]) w_phase[ctx_ctl] <= PH_DONE;
            else if (eng_grant[ctx_ctl]) w_phase[ctx_ctl] <= PH_STEPPING;
          end
          PH_STEPPING: begin
            if (cancel_now[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end else if (nx_restart) begin
              restart_walk(ctx_ctl[WCTX_W-1:0]);
              w_nocache[ctx_ctl] <= 1'b1;
            end else begin
              w_phase[ctx_ctl] <= nx_phase;
              w_ras_v[ctx_ctl] <= nx_ras_valid;
              if (gd_we) w_ga_need[ctx_ctl][gd_idx] <= gd_aneed;
              if (dneed_we) w_dneed[ctx_ctl] <= dneed_val;
              if (af_we) w_af_need[ctx_ctl][af_idx] <= af_need;
              if (s2r_we) w_s2r_fill[ctx_ctl][s2r_idx] <= s2r_fill;
              if (s2wcf_we) w_s2wcf_v[ctx_ctl][s2wcf_idx] <= 1'b1;
              if (s1f_we) w_s1f_v[ctx_ctl] <= 1'b1;
            end
          end
          PH_ADREQ: begin
            if (cancel_now[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end else if (w_stale[ctx_ctl]) begin
              restart_walk(ctx_ctl[WCTX_W-1:0]);
              w_timer[ctx_ctl]   <= {CSR_TIMEOUT_W{1'b0}};
              w_expired[ctx_ctl] <= 1'b0;
            end else if (!upd_any[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end else if (tmo_onehot[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
              w_ras_v[ctx_ctl] <= 1'b1;
            end else if (ad_fire && ad_grant[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_ADWAIT;
            end
          end
          PH_ADWAIT: begin
            if (ad_rsp_valid && ad_rsp_ctx == ctx_ctl[WCTX_W-1:0] && cancel_now[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end else if (ad_rsp_valid && ad_rsp_ctx == ctx_ctl[WCTX_W-1:0]) begin
              case (ad_rsp_status)
                AD_ST_DONE: begin
                  w_phase[ctx_ctl] <= PH_ADREQ;
                  if (w_ad_item[ctx_ctl] < NSLOT[ITEM_W-1:0]) begin
                    w_af_need[ctx_ctl][w_ad_item[ctx_ctl][2:0]] <= 1'b0;
                  end else if (w_ad_item[ctx_ctl] == ITEM_D) begin
                    w_dneed[ctx_ctl] <= 1'b0;
                  end else begin
                    w_ga_need[ctx_ctl][w_ad_off[ctx_ctl]] <= 1'b0;
                  end
                end
                AD_ST_CHANGED, AD_ST_ABORTED: begin
                  restart_walk(ctx_ctl[WCTX_W-1:0]);
                  if (ad_rsp_status == AD_ST_ABORTED) begin
                    w_timer[ctx_ctl]   <= {CSR_TIMEOUT_W{1'b0}};
                    w_expired[ctx_ctl] <= 1'b0;
                  end
                end
                default: begin
                  w_phase[ctx_ctl] <= PH_DONE;
                  w_ras_v[ctx_ctl] <= 1'b1;
                end
              endcase
            end else if (tmo_onehot[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_DONE;
              w_ras_v[ctx_ctl] <= 1'b1;
            end else if (ad_drop && !ad_ready && ad_ctx_q == ctx_ctl[WCTX_W-1:0]) begin
              w_phase[ctx_ctl] <= PH_DONE;
            end
          end
          PH_DONE: begin
            if (done_take[ctx_ctl]) begin
              // The registered mark is enough here. A descriptor that marks
              // the walk in this cycle also stales it, which holds the
              // translation back, so no marked walk reaches the fill phase.
              w_phase[ctx_ctl] <= (rec_ok[ctx_ctl] && !w_mark[ctx_ctl] && !w_cancel[ctx_ctl]) ?
                  PH_FILL : PH_IDLE;
              w_ras_v[ctx_ctl] <= 1'b0;
            end else if (done_restart[ctx_ctl]) begin
              restart_walk(ctx_ctl[WCTX_W-1:0]);
              w_timer[ctx_ctl]   <= {CSR_TIMEOUT_W{1'b0}};
              w_expired[ctx_ctl] <= 1'b0;
            end
          end
          PH_FILL: begin
            w_s1f_v[ctx_ctl] <= 1'b0;
            if (stale_hit[ctx_ctl]) begin
              w_phase[ctx_ctl] <= PH_IDLE;
              w_s2wcf_v[ctx_ctl] <= {NSLOT{1'b0}};
              w_s2r_fill[ctx_ctl] <= {NSLOT{1'b0}};
            end else begin
              if (s2wcf_grant[ctx_ctl]) w_s2wcf_v[ctx_ctl][s2wcf_slot] <= 1'b0;
              if (ntf_grant[ctx_ctl]) w_s2r_fill[ctx_ctl][ntf_slot] <= 1'b0;
              if (!((w_s2wcf_v[ctx_ctl] & ~({{(NSLOT - 1) {1'b0}}, s2wcf_grant[ctx_ctl]} << s2wcf_slot)) !=
                    {NSLOT{1'b0}}) &&
                  !((w_s2r_fill[ctx_ctl] & ~({{(NSLOT - 1) {1'b0}}, ntf_grant[ctx_ctl]} << ntf_slot)) !=
                    {NSLOT{1'b0}})) begin
                w_phase[ctx_ctl] <= PH_IDLE;
              end
            end
          end
          default: w_phase[ctx_ctl] <= PH_IDLE;
        endcase

        // Mark answer-only walks
        // The mark survives every restart and is dropped only when the
        // context takes its next request.
        if (wreq_fire && alloc_onehot[ctx_ctl]) begin
          w_mark[ctx_ctl] <= alloc_mark;
        end else if (mark_match[ctx_ctl]) begin
          w_mark[ctx_ctl] <= 1'b1;
        end

        // Mark stale walks
        // A descriptor that meets a restart still marks the walk, which costs at
        // most one more restart.
        if (stale_hit[ctx_ctl]) begin
          w_stale[ctx_ctl] <= 1'b1;
        end else if (ph_idle[ctx_ctl] || (ph_adreq[ctx_ctl] && w_stale[ctx_ctl]) ||
                     done_restart[ctx_ctl] ||
                     (w_phase[ctx_ctl] == PH_ADWAIT && ad_rsp_valid &&
                      ad_rsp_ctx == ctx_ctl[WCTX_W-1:0] && ad_rsp_status == AD_ST_ABORTED)) begin
          w_stale[ctx_ctl] <= 1'b0;
        end

        // Cancel walks whose result has not left
        if (done_take[ctx_ctl] || ph_idle[ctx_ctl]) begin
          w_cancel[ctx_ctl] <= 1'b0;
        end else if (cancel_match[ctx_ctl] && !ph_fill[ctx_ctl]) begin
          w_cancel[ctx_ctl] <= 1'b1;
        end
      end
    end
  end

  // Lookup, read, step and update registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_en <= 1'b0;
      s1lk_v_q <= 1'b0;
      s1lk_ctx_q <= {WCTX_W{1'b0}};
      s1p_v <= {PWC_LAT{1'b0}};
      s1p_ctx <= {(PWC_LAT * WCTX_W) {1'b0}};
      s2lk_v_q <= 1'b0;
      s2lk_ctx_q <= {WCTX_W{1'b0}};
      s2p_v <= {PWC_LAT{1'b0}};
      s2p_ctx <= {(PWC_LAT * WCTX_W) {1'b0}};
      rd_v_q <= 1'b0;
      rd_ctx_q <= {WCTX_W{1'b0}};
      ad_v_q <= 1'b0;
      ad_ctx_q <= {WCTX_W{1'b0}};
      eng_ctx_q <= {WCTX_W{1'b0}};
      done_cancel_last <= 1'b0;
    end else begin
      walk_en <= 1'b1;

      // Issue walk-cache lookups and track their answers
      s1lk_v_q <= s1lk_issue;
      s1lk_ctx_q <= s1lk_sel;
      s2lk_v_q <= s2lk_issue;
      s2lk_ctx_q <= s2lk_sel;
      s1p_v <= {s1p_v[PWC_LAT-2:0], s1lk_v_q};
      s1p_ctx <= {s1p_ctx[(PWC_LAT-1)*WCTX_W-1:0], s1lk_ctx_q};
      s2p_v <= {s2p_v[PWC_LAT-2:0], s2lk_v_q};
      s2p_ctx <= {s2p_ctx[(PWC_LAT-1)*WCTX_W-1:0], s2lk_ctx_q};

      // Hold a read until the memory port takes it
      if (rd_load) begin
        rd_v_q   <= rd_issue;
        rd_ctx_q <= rd_sel;
      end else if (rd_withdraw || rd_drop) begin
        rd_v_q <= 1'b0;
      end

      // Hold an update until the update engine takes it
      if (ad_load) begin
        ad_v_q   <= ad_issue;
        ad_ctx_q <= ad_sel;
      end else if (ad_withdraw || ad_drop) begin
        ad_v_q <= 1'b0;
      end

      // Grant the step engine
      eng_ctx_q <= eng_sel;

      // Note a cancelled result
      done_cancel_last <= done_valid && done_cancel_first;
    end
  end

  assign s1lk_valid = s1lk_v_q;
  assign s2lk_valid = s2lk_v_q;
  assign rd_valid = rd_v_q;
  assign rd_ctx = rd_ctx_q;
  assign ad_valid = ad_v_q;
  assign ad_ctx = ad_ctx_q;
  assign eng_ctx = eng_ctx_q;
  assign eng_nocache = w_nocache[eng_ctx_q];
  assign eng_ga_need = w_ga_need[eng_ctx_q];
  assign eng_dneed = w_dneed[eng_ctx_q];
  assign stale = w_stale;
  assign mark = w_mark;
  assign cancel = w_cancel;

endmodule
