// L1 TLB pending slots and responses

module pst_l1_slots (
    clk,
    rst_n,
    notice_valid,
    notice_mqid,
    fill_rec,
    fill_frees,
    fill_idx,
    fill_acc,
    fill_user,
    fill_kill,
    flush_kill,
    wait_on,
    sl_ctx,
    sl_match,
    s2_match,
    mq_free_any,
    rp_count,
    rp_sel,
    rp_id,
    rp_va,
    rp_acc,
    rp_user,
    rp_ctx,
    rp_own,
    rp_mark,
    ans_pend,
    notice_wait,
    room,
    s2_valid,
    s2_replay,
    s2_id,
    s2_va,
    s2_acc,
    s2_user,
    s2_ctx,
    s2_hit,
    s2_kill,
    s2_data,
    s2_to_wait,
    s2_to_replay,
    s2_wait_idx,
    s2_mark,
    lk_rsp_valid,
    lk_rsp_id,
    lk_rsp_status,
    lk_rsp_pa,
    lk_rsp_size,
    lk_rsp_memtype,
    lk_rsp_perm,
    lk_rsp_fault_stage,
    lk_rsp_fault_level,
    lk_rsp_fault_cause,
    lk_rsp_fault_table,
    lk_rsp_fault_gva,
    lk_rsp_fault_ipa
);
  parameter NUM_PORTS = 1;
  `include "pst_defs.vh"

  localparam SLOTS = L1_SLOTS;
  localparam SLOT_W = 3;
  localparam NP = NUM_PORTS;
  localparam NSL = NP * SLOTS;
  localparam RP_CNT_W = 5;
  localparam MQ_N = 8;

  // Array data layout, as in pst_l1_array
  localparam D_PPN_LSB = 0;
  localparam D_SIZE_LSB = D_PPN_LSB + PN_W;
  localparam D_GSIZE_LSB = D_SIZE_LSB + SIZE_W;
  localparam D_PERM_LSB = D_GSIZE_LSB + SIZE_W;
  localparam D_MT_LSB = D_PERM_LSB + PERM_W;
  localparam D_DIRTY = D_MT_LSB + MT_W;
  localparam DATA_W = D_DIRTY + 1;

  // Stored answer {addr, table, cause, level, stage, perm, memtype, size, status}
  localparam A_STATUS_LSB = 0;
  localparam A_SIZE_LSB = A_STATUS_LSB + STATUS_W;
  localparam A_MT_LSB = A_SIZE_LSB + SIZE_W;
  localparam A_PERM_LSB = A_MT_LSB + MT_W;
  localparam A_STAGE = A_PERM_LSB + PERM_W;
  localparam A_LEVEL_LSB = A_STAGE + 1;
  localparam A_CAUSE_LSB = A_LEVEL_LSB + 2;
  localparam A_TABLE = A_CAUSE_LSB + CAUSE_W;
  localparam A_ADDR_LSB = A_TABLE + 1;
  localparam ANS_W = A_ADDR_LSB + PA_W;

  // Slot states
  localparam [2:0] SL_FREE = 3'd0;
  localparam [2:0] SL_WAIT = 3'd1;
  localparam [2:0] SL_ANSWER = 3'd2;
  localparam [2:0] SL_REPLAY = 3'd3;
  localparam [2:0] SL_FLY = 3'd4;
  localparam [2:0] SL_SENT = 3'd5;

  input clk;
  input rst_n;
  input notice_valid;
  input [MQ_ID_W-1:0] notice_mqid;
  input [RREC_W-1:0] fill_rec;
  input fill_frees;
  input [MQ_ID_W-1:0] fill_idx;
  input [ACC_W-1:0] fill_acc;
  input fill_user;
  input fill_kill;
  input [NP-1:0] flush_kill;
  output [NP*MQ_N-1:0] wait_on;
  output [NSL*CTX_W-1:0] sl_ctx;
  input [NSL-1:0] sl_match;
  input [NP-1:0] s2_match;
  input mq_free_any;
  output [RP_CNT_W-1:0] rp_count;
  output [NP-1:0] rp_sel;
  output [NP*LK_ID_W-1:0] rp_id;
  output [NP*VA_W-1:0] rp_va;
  output [NP*ACC_W-1:0] rp_acc;
  output [NP-1:0] rp_user;
  output [NP*CTX_W-1:0] rp_ctx;
  output [NP-1:0] rp_own;
  output [NP-1:0] rp_mark;
  output [NP-1:0] ans_pend;
  output [NP-1:0] notice_wait;
  output [NP-1:0] room;
  input [NP-1:0] s2_valid;
  input [NP-1:0] s2_replay;
  input [NP*LK_ID_W-1:0] s2_id;
  input [NP*VA_W-1:0] s2_va;
  input [NP*ACC_W-1:0] s2_acc;
  input [NP-1:0] s2_user;
  input [NP*CTX_W-1:0] s2_ctx;
  input [NP-1:0] s2_hit;
  input [NP-1:0] s2_kill;
  input [NP*DATA_W-1:0] s2_data;
  input [NP-1:0] s2_to_wait;
  input [NP-1:0] s2_to_replay;
  input [NP*MQ_ID_W-1:0] s2_wait_idx;
  output [NP-1:0] s2_mark;
  output [NP-1:0] lk_rsp_valid;
  output [NP*LK_ID_W-1:0] lk_rsp_id;
  output [NP*STATUS_W-1:0] lk_rsp_status;
  output [NP*PA_W-1:0] lk_rsp_pa;
  output [NP*SIZE_W-1:0] lk_rsp_size;
  output [NP*MT_W-1:0] lk_rsp_memtype;
  output [NP*PERM_W-1:0] lk_rsp_perm;
  output [NP-1:0] lk_rsp_fault_stage;
  output [NP*2-1:0] lk_rsp_fault_level;
  output [NP*CAUSE_W-1:0] lk_rsp_fault_cause;
  output [NP-1:0] lk_rsp_fault_table;
  output [NP*VA_W-1:0] lk_rsp_fault_gva;
  output [NP*PA_W-1:0] lk_rsp_fault_ipa;

  // Slot registers
  reg [2:0] l1_sl_state_q[0:NSL-1];
  reg [MQ_ID_W-1:0] l1_sl_mq_q[0:NSL-1];
  reg [LK_ID_W-1:0] l1_sl_id_q[0:NSL-1];
  reg [VA_W-1:0] l1_sl_va_q[0:NSL-1];
  reg [ACC_W-1:0] l1_sl_acc_q[0:NSL-1];
  reg [NSL-1:0] l1_sl_user_q;
  reg [NSL-1:0] l1_sl_own_q;
  reg [NSL-1:0] l1_sl_mark_q;
  reg [CTX_W-1:0] l1_sl_ctx_q[0:NSL-1];
  reg [ANS_W-1:0] l1_sl_ans_q[0:NSL-1];

  // Slot age, bit a*NSL+b set when slot a was taken before slot b
  reg [NSL*NSL-1:0] l1_sl_older_q;

  // Replay slot in stage 2
  reg [NP*SLOT_W-1:0] l1_slot_s2;

  // Response registers
  reg [NP-1:0] l1_rsp_valid_q;
  reg [NP*LK_ID_W-1:0] l1_rsp_id_q;
  reg [NP*VA_W-1:0] l1_rsp_va_q;
  reg [NP*ANS_W-1:0] l1_rsp_ans_q;

  // Answers of last cycle's fill, taken back by a late kill
  reg [NSL-1:0] l1_fill_answer_q;
  reg [NP-1:0] l1_rsp_fill_q;

  reg [NSL-1:0] l1_rp_oldest;
  reg [RP_CNT_W-1:0] l1_rp_count;
  reg [NP-1:0] l1_rp_sel;
  reg [NP*SLOT_W-1:0] l1_rp_slot;
  reg [NP*LK_ID_W-1:0] l1_rp_id;
  reg [NP*VA_W-1:0] l1_rp_va;
  reg [NP*ACC_W-1:0] l1_rp_acc;
  reg [NP-1:0] l1_rp_user;
  reg [NP*CTX_W-1:0] l1_rp_ctx;
  reg [NP-1:0] l1_rp_own;
  reg [NP-1:0] l1_rp_mark;
  reg [NP-1:0] l1_s2_mark;
  reg [NP-1:0] l1_ans_pend;
  reg [NP-1:0] l1_notice_wait;
  reg [NP-1:0] l1_room;
  reg [NP*SLOT_W-1:0] l1_new_slot_s2;
  reg [NP*ANS_W-1:0] l1_hit_ans_s2;
  reg [NSL-1:0] l1_fill_answer;
  reg [NSL-1:0] l1_fill_replay;
  reg [NSL*ANS_W-1:0] l1_fill_ans;
  reg [NP-1:0] l1_direct;
  reg [NP*SLOT_W-1:0] l1_direct_slot;
  reg [NP-1:0] l1_drain;
  reg [NP*SLOT_W-1:0] l1_drain_slot;
  reg [NP-1:0] l1_park_s2;
  reg [NP-1:0] l1_rsp_hit_s2;
  reg [NP*MQ_N-1:0] l1_wait_on;

  wire fill_ok = (fill_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
  wire fill_cancelled = (fill_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED);


  // Page base joined with the request offset
  function automatic [PA_W-1:0] make_pa;
    input [PN_W-1:0] ppn;
    input [SIZE_W-1:0] size;
    input [29:0] va;
    begin
      case (size)
        SIZE_2M: make_pa = {ppn[PN_W-1:9], va[20:0]};
        SIZE_1G: make_pa = {ppn[PN_W-1:18], va[29:0]};
        default: make_pa = {ppn, va[11:0]};
      endcase
    end
  endfunction

  // Access check against a fill
  `include "pst_access.vh"

  // Answer built from a translation
  function automatic [ANS_W-1:0] ok_answer;
    input [PN_W-1:0] ppn;
    input [SIZE_W-1:0] size;
    input [MT_W-1:0] memtype;
    input [PERM_W-1:0] perm;
    input [29:0] va;
    begin
      ok_answer = {ANS_W{1'b0}};
      ok_answer[A_STATUS_LSB+:STATUS_W] = STATUS_OK;
      ok_answer[A_SIZE_LSB+:SIZE_W] = size;
      ok_answer[A_MT_LSB+:MT_W] = memtype;
      ok_answer[A_PERM_LSB+:PERM_W] = perm;
      ok_answer[A_ADDR_LSB+:PA_W] = make_pa(ppn, size, va);
    end
  endfunction

  // Answer built from a fault or error record
  function automatic [ANS_W-1:0] fault_answer;
    input [RREC_W-1:0] rec;
    input [11:0] va;
    reg [PA_W-1:0] ipa;
    begin
      ipa = rec[RREC_FIPA_LSB+:PA_W];
      if ((rec[RREC_FSTAGE_LSB] == STAGE_2) && !rec[RREC_FTABLE_LSB]) ipa[11:0] = va[11:0];
      fault_answer = {ANS_W{1'b0}};
      fault_answer[A_STATUS_LSB+:STATUS_W] = rec[RREC_STATUS_LSB+:STATUS_W];
      fault_answer[A_STAGE] = rec[RREC_FSTAGE_LSB];
      fault_answer[A_LEVEL_LSB+:2] = rec[RREC_FLEVEL_LSB+:2];
      fault_answer[A_CAUSE_LSB+:CAUSE_W] = rec[RREC_FCAUSE_LSB+:CAUSE_W];
      fault_answer[A_TABLE] = rec[RREC_FTABLE_LSB];
      fault_answer[A_ADDR_LSB+:PA_W] = ipa;
    end
  endfunction

  // Check every waiting slot against the fill
  always @* begin : b_fill_slots
    integer s;
    l1_fill_answer = {NSL{1'b0}};
    l1_fill_replay = {NSL{1'b0}};
    l1_fill_ans = {NSL * ANS_W{1'b0}};
    for (s = 0; s < NSL; s = s + 1) begin
      if (fill_frees && (l1_sl_state_q[s] == SL_WAIT) && (l1_sl_mq_q[s] == fill_idx)) begin
        if (fill_ok) begin
          l1_fill_ans[s*ANS_W+:ANS_W] = ok_answer(
            fill_rec[RREC_PPN_LSB+:PN_W],
            fill_rec[RREC_SIZE_LSB+:SIZE_W],
            fill_rec[RREC_MT_LSB+:MT_W],
            fill_rec[RREC_PERM_LSB+:PERM_W],
            l1_sl_va_q[s][29:0]
          );
          if (perm_ok(
                  l1_sl_acc_q[s],
                  l1_sl_user_q[s],
                  fill_rec[RREC_PERM_LSB+:PERM_W],
                  fill_rec[RREC_DIRTY_LSB]
              ))
            l1_fill_answer[s] = 1'b1;
          else l1_fill_replay[s] = 1'b1;
        end else begin
          l1_fill_ans[s*ANS_W+:ANS_W] = fault_answer(fill_rec, l1_sl_va_q[s][11:0]);
          // A cancel answer meant for an orphan never reaches a port, so a
          // waiter that meets one asks again
          if (!fill_cancelled && (l1_sl_acc_q[s] == fill_acc) && (l1_sl_user_q[s] == fill_user))
            l1_fill_answer[s] = 1'b1;
          else l1_fill_replay[s] = 1'b1;
        end
      end
    end
  end

  // List the miss-queue entries each port waits on
  always @* begin : b_wait_on
    integer p;
    integer s;
    integer e;
    l1_wait_on = {NP * MQ_N{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        for (e = 0; e < MQ_N; e = e + 1) begin
          if ((l1_sl_state_q[p*SLOTS+s] == SL_WAIT) && (l1_sl_mq_q[p*SLOTS+s] == e[MQ_ID_W-1:0]))
            l1_wait_on[p*MQ_N+e] = 1'b1;
        end
      end
    end
  end

  assign wait_on = l1_wait_on;

  // Pick the oldest replay of the whole TLB
  // Replays go strictly in acceptance order, one per cycle, and only the
  // oldest may go, so no replay is passed over by a younger one.
  always @* begin : b_replay_pick
    integer a;
    integer b;
    l1_rp_oldest = {NSL{1'b0}};
    l1_rp_count  = {RP_CNT_W{1'b0}};
    for (b = 0; b < NSL; b = b + 1) begin
      if ((l1_sl_state_q[b] == SL_REPLAY) || (l1_sl_state_q[b] == SL_FLY))
        l1_rp_count = l1_rp_count + 1'b1;
      l1_rp_oldest[b] = (l1_sl_state_q[b] == SL_REPLAY);
      for (a = 0; a < NSL; a = a + 1) begin
        if ((a != b) && (l1_sl_state_q[a] == SL_REPLAY) && l1_sl_older_q[a*NSL+b])
          l1_rp_oldest[b] = 1'b0;
      end
    end
  end

  // Sum up each port's slots for acceptance
  // A replay takes its port's stage 1 only while a miss-queue entry is free
  // and no answer waits on the port.
  always @* begin : b_port_status
    integer p;
    integer s;
    integer free_count;
    l1_ans_pend = {NP{1'b0}};
    l1_notice_wait = {NP{1'b0}};
    l1_rp_sel = {NP{1'b0}};
    l1_rp_slot = {NP * SLOT_W{1'b0}};
    l1_room = {NP{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      free_count = 0;
      for (s = SLOTS - 1; s >= 0; s = s - 1) begin
        if (l1_sl_state_q[p*SLOTS+s] == SL_ANSWER) l1_ans_pend[p] = 1'b1;
        if (notice_valid && (l1_sl_state_q[p*SLOTS+s] == SL_WAIT) &&
            (l1_sl_mq_q[p*SLOTS+s] == notice_mqid))
          l1_notice_wait[p] = 1'b1;
        if (l1_rp_oldest[p*SLOTS+s]) begin
          l1_rp_sel[p] = 1'b1;
          l1_rp_slot[p*SLOT_W+:SLOT_W] = s[SLOT_W-1:0];
        end
        if (l1_sl_state_q[p*SLOTS+s] == SL_FREE) free_count = free_count + 1;
      end
      l1_room[p]   = (free_count >= ((s2_valid[p] && !s2_replay[p]) ? 2 : 1));
      l1_rp_sel[p] = l1_rp_sel[p] && rst_n && !l1_ans_pend[p] && mq_free_any;
    end
  end

  // Read the replaying slot
  always @* begin : b_replay_read
    integer p;
    // Slot indices use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    integer k;
    /* verilator lint_on UNUSEDSIGNAL */
    for (p = 0; p < NP; p = p + 1) begin
      k = p * SLOTS + {{(32 - SLOT_W) {1'b0}}, l1_rp_slot[p*SLOT_W+:SLOT_W]};
      l1_rp_id[p*LK_ID_W+:LK_ID_W] = l1_sl_id_q[k];
      l1_rp_va[p*VA_W+:VA_W] = l1_sl_va_q[k];
      l1_rp_acc[p*ACC_W+:ACC_W] = l1_sl_acc_q[k];
      l1_rp_user[p] = l1_sl_user_q[k];
      l1_rp_ctx[p*CTX_W+:CTX_W] = l1_sl_ctx_q[k];
      l1_rp_own[p] = l1_sl_own_q[k];
      l1_rp_mark[p] = l1_sl_mark_q[k];
    end
  end

  // Mark the stage-2 request
  // A replay keeps its slot's mark, and the result goes to the miss queue
  // with the request, so a slot that allocates or joins an entry in the
  // cycle of its compare passes the mark on.
  always @* begin : b_s2_mark
    integer p;
    // Slot indices use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    integer k;
    /* verilator lint_on UNUSEDSIGNAL */
    for (p = 0; p < NP; p = p + 1) begin
      k = p * SLOTS + {{(32 - SLOT_W) {1'b0}}, l1_slot_s2[p*SLOT_W+:SLOT_W]};
      l1_s2_mark[p] = s2_match[p] || (s2_replay[p] && l1_sl_mark_q[k]);
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < NSL; gs = gs + 1) begin : g_ctx
      assign sl_ctx[gs*CTX_W+:CTX_W] = l1_sl_ctx_q[gs];
    end
  endgenerate

  assign s2_mark = l1_s2_mark;

  assign rp_count = l1_rp_count;
  assign rp_sel = l1_rp_sel;
  assign rp_id = l1_rp_id;
  assign rp_va = l1_rp_va;
  assign rp_acc = l1_rp_acc;
  assign rp_user = l1_rp_user;
  assign rp_ctx = l1_rp_ctx;
  assign rp_own = l1_rp_own;
  assign rp_mark = l1_rp_mark;
  assign ans_pend = l1_ans_pend;
  assign notice_wait = l1_notice_wait;
  assign room = l1_room;

  // Take a slot in stage 2, hit or miss
  always @* begin : b_new_slot
    integer p;
    integer s;
    l1_new_slot_s2 = {NP * SLOT_W{1'b0}};
    l1_hit_ans_s2  = {NP * ANS_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      l1_hit_ans_s2[p*ANS_W+:ANS_W] = ok_answer(
        s2_data[p*DATA_W+D_PPN_LSB+:PN_W],
        s2_data[p*DATA_W+D_SIZE_LSB+:SIZE_W],
        s2_data[p*DATA_W+D_MT_LSB+:MT_W],
        s2_data[p*DATA_W+D_PERM_LSB+:PERM_W],
        s2_va[p*VA_W+:30]
      );
      if (s2_replay[p]) l1_new_slot_s2[p*SLOT_W+:SLOT_W] = l1_slot_s2[p*SLOT_W+:SLOT_W];
      else begin
        for (s = SLOTS - 1; s >= 0; s = s - 1) begin
          if (l1_sl_state_q[p*SLOTS+s] == SL_FREE) l1_new_slot_s2[p*SLOT_W+:SLOT_W] = s[SLOT_W-1:0];
        end
      end
    end
  end

  // Pick the response source of each port
  // The first answer of a fill goes out directly, because the notice kept
  // new requests out of this stage-2 cycle. A replay that hits in the same
  // cycle parks its answer in its slot. A hit on an entry that a descriptor
  // covers now is not answered and replays. No parked answer drains in the
  // cycle of a fill kill, because it may belong to the killed fill.
  always @* begin : b_rsp_source
    integer p;
    integer s;
    l1_direct = {NP{1'b0}};
    l1_direct_slot = {NP * SLOT_W{1'b0}};
    l1_drain = {NP{1'b0}};
    l1_drain_slot = {NP * SLOT_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      for (s = SLOTS - 1; s >= 0; s = s - 1) begin
        if (l1_fill_answer[p*SLOTS+s]) begin
          l1_direct[p] = 1'b1;
          l1_direct_slot[p*SLOT_W+:SLOT_W] = s[SLOT_W-1:0];
        end
        if (l1_sl_state_q[p*SLOTS+s] == SL_ANSWER) begin
          l1_drain[p] = !s2_hit[p];
          l1_drain_slot[p*SLOT_W+:SLOT_W] = s[SLOT_W-1:0];
        end
      end
      if (l1_direct[p] || fill_kill) l1_drain[p] = 1'b0;
    end
    l1_park_s2 = s2_hit & ~s2_kill & l1_direct;
    l1_rsp_hit_s2 = s2_hit & ~s2_kill & ~l1_direct;
  end

  // Update the slot states
  always @(posedge clk or negedge rst_n) begin : b_slot_state
    integer p;
    integer s;
    // Slot indices use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    integer k;
    /* verilator lint_on UNUSEDSIGNAL */
    if (!rst_n) begin
      for (s = 0; s < NSL; s = s + 1) l1_sl_state_q[s] <= SL_FREE;
      l1_sl_own_q  <= {NSL{1'b0}};
      l1_sl_mark_q <= {NSL{1'b0}};
    end else begin
      l1_sl_mark_q <= l1_sl_mark_q | sl_match;
      for (p = 0; p < NP; p = p + 1) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          k = p * SLOTS + s;
          // Free a sent slot, or replay it and the answers parked with it
          // when the fill is killed
          if (l1_sl_state_q[k] == SL_SENT) l1_sl_state_q[k] <= fill_kill ? SL_REPLAY : SL_FREE;
          if (fill_kill && l1_fill_answer_q[k] && (l1_sl_state_q[k] == SL_ANSWER))
            l1_sl_state_q[k] <= SL_REPLAY;
          if (l1_fill_answer[k]) begin
            if (l1_direct[p] && (l1_direct_slot[p*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]))
              l1_sl_state_q[k] <= SL_SENT;
            else l1_sl_state_q[k] <= SL_ANSWER;
          end
          if (l1_fill_replay[k]) begin
            l1_sl_state_q[k] <= SL_REPLAY;
            l1_sl_own_q[k]   <= 1'b1;
          end
          if (l1_drain[p] && (l1_drain_slot[p*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]))
            l1_sl_state_q[k] <= SL_FREE;
          if (l1_rp_sel[p] && (l1_rp_slot[p*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]))
            l1_sl_state_q[k] <= SL_FLY;
        end
        k = p * SLOTS + {{(32 - SLOT_W) {1'b0}}, l1_new_slot_s2[p*SLOT_W+:SLOT_W]};
        if (s2_valid[p] && !s2_replay[p]) l1_sl_own_q[k] <= 1'b0;
        if (s2_valid[p]) l1_sl_mark_q[k] <= l1_s2_mark[p];
        if (s2_to_wait[p]) l1_sl_state_q[k] <= SL_WAIT;
        else if (s2_to_replay[p]) l1_sl_state_q[k] <= SL_REPLAY;
        else if (s2_hit[p] && s2_kill[p]) l1_sl_state_q[k] <= SL_REPLAY;
        else if (l1_park_s2[p]) l1_sl_state_q[k] <= SL_ANSWER;
        else if (s2_valid[p] && s2_replay[p]) l1_sl_state_q[k] <= SL_FREE;

        // Free every slot of a flushed port, last so that it wins
        if (flush_kill[p]) begin
          for (s = 0; s < SLOTS; s = s + 1) l1_sl_state_q[p*SLOTS+s] <= SL_FREE;
        end
      end
    end
  end

  // Age the slots
  // A slot taken by a new request in stage 2 becomes younger than every
  // other slot, and the lower port counts as older within one cycle.
  always @(posedge clk or negedge rst_n) begin : b_slot_age
    integer a;
    integer b;
    reg [NSL-1:0] taken;
    if (!rst_n) l1_sl_older_q <= {NSL * NSL{1'b0}};
    else begin
      taken = {NSL{1'b0}};
      for (a = 0; a < NP; a = a + 1) begin
        if (s2_valid[a] && !s2_replay[a])
          taken[a*SLOTS+{{(32-SLOT_W) {1'b0}}, l1_new_slot_s2[a*SLOT_W+:SLOT_W]}] = 1'b1;
      end
      for (a = 0; a < NSL; a = a + 1) begin
        for (b = 0; b < NSL; b = b + 1) begin
          if (a != b) begin
            if (taken[a] && taken[b]) l1_sl_older_q[a*NSL+b] <= (a < b);
            else if (taken[b]) l1_sl_older_q[a*NSL+b] <= 1'b1;
            else if (taken[a]) l1_sl_older_q[a*NSL+b] <= 1'b0;
          end
        end
      end
    end
  end

  // Capture slot payloads
  always @(posedge clk) begin : b_slot_data
    integer p;
    integer s;
    // Slot indices use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    integer k;
    /* verilator lint_on UNUSEDSIGNAL */
    for (p = 0; p < NP; p = p + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        k = p * SLOTS + s;
        if (l1_fill_answer[k]) l1_sl_ans_q[k] <= l1_fill_ans[k*ANS_W+:ANS_W];
      end
      k = p * SLOTS + {{(32 - SLOT_W) {1'b0}}, l1_new_slot_s2[p*SLOT_W+:SLOT_W]};
      if (l1_park_s2[p]) l1_sl_ans_q[k] <= l1_hit_ans_s2[p*ANS_W+:ANS_W];
      if (s2_valid[p]) begin
        l1_sl_mq_q[k]   <= s2_wait_idx[p*MQ_ID_W+:MQ_ID_W];
        l1_sl_id_q[k]   <= s2_id[p*LK_ID_W+:LK_ID_W];
        l1_sl_va_q[k]   <= s2_va[p*VA_W+:VA_W];
        l1_sl_acc_q[k]  <= s2_acc[p*ACC_W+:ACC_W];
        l1_sl_user_q[k] <= s2_user[p];
        l1_sl_ctx_q[k]  <= s2_ctx[p*CTX_W+:CTX_W];
      end
    end
  end

  always @(posedge clk) begin : b_slot_s2
    l1_slot_s2 <= l1_rp_slot;
  end

  // Register the responses
  // Every response that a flushed port would register now belongs to a
  // lookup accepted before the flush, so the flush clears them all.
  always @(posedge clk or negedge rst_n) begin : b_rsp_ctrl
    if (!rst_n) begin
      l1_rsp_valid_q <= {NP{1'b0}};
      l1_rsp_fill_q <= {NP{1'b0}};
      l1_fill_answer_q <= {NSL{1'b0}};
    end else begin
      l1_rsp_valid_q <= (l1_rsp_hit_s2 | l1_direct | l1_drain) & ~flush_kill;
      l1_rsp_fill_q <= l1_direct;
      l1_fill_answer_q <= l1_fill_answer;
    end
  end

  always @(posedge clk) begin : b_rsp_data
    integer p;
    // Slot indices use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    integer k;
    /* verilator lint_on UNUSEDSIGNAL */
    for (p = 0; p < NP; p = p + 1) begin
      if (l1_direct[p]) begin
        k = p * SLOTS + {{(32 - SLOT_W) {1'b0}}, l1_direct_slot[p*SLOT_W+:SLOT_W]};
        l1_rsp_id_q[p*LK_ID_W+:LK_ID_W] <= l1_sl_id_q[k];
        l1_rsp_va_q[p*VA_W+:VA_W] <= l1_sl_va_q[k];
        l1_rsp_ans_q[p*ANS_W+:ANS_W] <= l1_fill_ans[k*ANS_W+:ANS_W];
      end else if (s2_hit[p]) begin
        l1_rsp_id_q[p*LK_ID_W+:LK_ID_W] <= s2_id[p*LK_ID_W+:LK_ID_W];
        l1_rsp_va_q[p*VA_W+:VA_W] <= s2_va[p*VA_W+:VA_W];
        l1_rsp_ans_q[p*ANS_W+:ANS_W] <= l1_hit_ans_s2[p*ANS_W+:ANS_W];
      end else if (l1_drain[p]) begin
        k = p * SLOTS + {{(32 - SLOT_W) {1'b0}}, l1_drain_slot[p*SLOT_W+:SLOT_W]};
        l1_rsp_id_q[p*LK_ID_W+:LK_ID_W] <= l1_sl_id_q[k];
        l1_rsp_va_q[p*VA_W+:VA_W] <= l1_sl_va_q[k];
        l1_rsp_ans_q[p*ANS_W+:ANS_W] <= l1_sl_ans_q[k];
      end
    end
  end

  // Drive the response ports
  // A fill answer is withheld in its response cycle when the fill is killed.
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_rsp
      wire [ANS_W-1:0] ans = l1_rsp_ans_q[gp*ANS_W+:ANS_W];
      wire is_ok = (ans[A_STATUS_LSB+:STATUS_W] == STATUS_OK);
      assign lk_rsp_valid[gp] = l1_rsp_valid_q[gp] && !(l1_rsp_fill_q[gp] && fill_kill);
      assign lk_rsp_id[gp*LK_ID_W+:LK_ID_W] = l1_rsp_id_q[gp*LK_ID_W+:LK_ID_W];
      assign lk_rsp_status[gp*STATUS_W+:STATUS_W] = ans[A_STATUS_LSB+:STATUS_W];
      assign lk_rsp_pa[gp*PA_W+:PA_W] = is_ok ? ans[A_ADDR_LSB+:PA_W] : {PA_W{1'b0}};
      assign lk_rsp_size[gp*SIZE_W+:SIZE_W] = ans[A_SIZE_LSB+:SIZE_W];
      assign lk_rsp_memtype[gp*MT_W+:MT_W] = ans[A_MT_LSB+:MT_W];
      assign lk_rsp_perm[gp*PERM_W+:PERM_W] = ans[A_PERM_LSB+:PERM_W];
      assign lk_rsp_fault_stage[gp] = ans[A_STAGE];
      assign lk_rsp_fault_level[gp*2+:2] = ans[A_LEVEL_LSB+:2];
      assign lk_rsp_fault_cause[gp*CAUSE_W+:CAUSE_W] = ans[A_CAUSE_LSB+:CAUSE_W];
      assign lk_rsp_fault_table[gp] = ans[A_TABLE];
      assign lk_rsp_fault_gva[gp*VA_W+:VA_W] = is_ok ? {VA_W{1'b0}} : l1_rsp_va_q[gp*VA_W+:VA_W];
      assign lk_rsp_fault_ipa[gp*PA_W+:PA_W] = is_ok ? {PA_W{1'b0}} : ans[A_ADDR_LSB+:PA_W];
    end
  endgenerate

endmodule
