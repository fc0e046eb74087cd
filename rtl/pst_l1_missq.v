// L1 TLB merging miss queue

module pst_l1_missq (
    clk,
    rst_n,
    core_id,
    s1_key,
    s1_acc,
    s1_user,
    s1_mark,
    s1_match,
    s1_same,
    busy,
    mark,
    free_any,
    alloc_valid,
    alloc_idx,
    alloc_key,
    alloc_acc,
    alloc_user,
    wait_valid,
    wait_idx,
    wait_mark,
    keys,
    out_ctx,
    ent_match,
    alloc_match,
    out_match,
    sel_idx,
    sel_key,
    sel_acc,
    sel_user,
    sel_wait,
    done_valid,
    done_idx,
    done_resend,
    done_mark,
    flush_valid,
    flush_live,
    orphan,
    mq_orphan,
    mreq_valid,
    mreq_ready,
    mreq
);
  parameter NUM_PORTS = 1;
  `include "pst_defs.vh"

  localparam MQ_N = 8;
  localparam KEY_W = CTX_W + PN_W;

  localparam [1:0] MQ_FREE = 2'd0;
  localparam [1:0] MQ_SEND = 2'd1;
  localparam [1:0] MQ_WAIT = 2'd2;

  input clk;
  input rst_n;
  input [CORE_W-1:0] core_id;
  input [NUM_PORTS*KEY_W-1:0] s1_key;
  input [NUM_PORTS*ACC_W-1:0] s1_acc;
  input [NUM_PORTS-1:0] s1_user;
  input [NUM_PORTS-1:0] s1_mark;
  output [NUM_PORTS*MQ_N-1:0] s1_match;
  output [NUM_PORTS*MQ_N-1:0] s1_same;
  output [MQ_N-1:0] busy;
  output [MQ_N-1:0] mark;
  output free_any;
  input [NUM_PORTS-1:0] alloc_valid;
  input [NUM_PORTS*MQ_ID_W-1:0] alloc_idx;
  input [NUM_PORTS*KEY_W-1:0] alloc_key;
  input [NUM_PORTS*ACC_W-1:0] alloc_acc;
  input [NUM_PORTS-1:0] alloc_user;
  input [NUM_PORTS-1:0] wait_valid;
  input [NUM_PORTS*MQ_ID_W-1:0] wait_idx;
  input [NUM_PORTS-1:0] wait_mark;
  output [MQ_N*KEY_W-1:0] keys;
  output [CTX_W-1:0] out_ctx;
  input [MQ_N-1:0] ent_match;
  input [NUM_PORTS-1:0] alloc_match;
  input out_match;
  input [MQ_ID_W-1:0] sel_idx;
  output [KEY_W-1:0] sel_key;
  output [ACC_W-1:0] sel_acc;
  output sel_user;
  output sel_wait;
  input done_valid;
  input [MQ_ID_W-1:0] done_idx;
  input done_resend;
  output done_mark;
  input flush_valid;
  input [MQ_N-1:0] flush_live;
  output [MQ_N-1:0] orphan;
  output [MQ_N-1:0] mq_orphan;
  output mreq_valid;
  input mreq_ready;
  output [MREQ_W-1:0] mreq;

  reg [1:0] mq_state_q[0:MQ_N-1];
  reg [KEY_W-1:0] mq_key_q[0:MQ_N-1];
  reg [ACC_W-1:0] mq_acc_q[0:MQ_N-1];
  reg [MQ_N-1:0] mq_user_q;
  reg mq_out_valid_q;
  reg [MREQ_W-1:0] mq_out_q;
  reg [MQ_ID_W-1:0] mq_next_q;
  reg [MQ_N-1:0] mq_mark_q;
  reg [MQ_N-1:0] mq_orph_q;
  reg [MQ_N-1:0] mq_orphan_q;

  reg [NUM_PORTS*MQ_N-1:0] mq_match_s1;
  reg [NUM_PORTS*MQ_N-1:0] mq_same_s1;
  reg [MQ_N-1:0] mq_busy;
  reg [MQ_N-1:0] mq_send;
  reg mq_load;
  reg mq_load_found;
  reg [MQ_ID_W-1:0] mq_load_idx;
  reg mq_load_new;
  reg [MQ_N-1:0] mq_new_send;
  reg mq_send_found;
  reg [MQ_ID_W-1:0] mq_send_idx;
  reg [MQ_N-1:0] mq_mark_next;
  reg [MREQ_W-1:0] mq_mreq;
  reg [MQ_N-1:0] mq_busy_next;
  reg [MQ_N-1:0] mq_wait_next;
  reg [MQ_N-1:0] mq_held_next;
  reg [MQ_N-1:0] mq_orph_next;


  // Match stage-1 keys and list busy entries
  always @* begin : b_match
    integer i;
    integer p;
    mq_match_s1 = {NUM_PORTS * MQ_N{1'b0}};
    mq_same_s1 = {NUM_PORTS * MQ_N{1'b0}};
    mq_busy = {MQ_N{1'b0}};
    mq_send = {MQ_N{1'b0}};
    for (i = 0; i < MQ_N; i = i + 1) begin
      mq_busy[i] = (mq_state_q[i] != MQ_FREE);
      mq_send[i] = (mq_state_q[i] == MQ_SEND) && !mq_orph_q[i];
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        mq_match_s1[p*MQ_N+i] = mq_busy[i] && (!mq_mark_q[i] || s1_mark[p]) &&
            (mq_key_q[i] == s1_key[p*KEY_W+:KEY_W]);
        mq_same_s1[p*MQ_N+i] = mq_match_s1[p*MQ_N+i] &&
            (mq_acc_q[i] == s1_acc[p*ACC_W+:ACC_W]) && (mq_user_q[i] == s1_user[p]);
      end
    end
  end

  assign s1_match = mq_match_s1;
  assign s1_same = mq_same_s1;
  assign busy = mq_busy;
  assign mark = mq_mark_q;
  assign orphan = mq_orph_q;
  assign mq_orphan = mq_orphan_q;
  assign out_ctx = mq_out_q[MREQ_CTX_LSB+:CTX_W];

  genvar gk;
  generate
    for (gk = 0; gk < MQ_N; gk = gk + 1) begin : g_keys
      assign keys[gk*KEY_W+:KEY_W] = mq_key_q[gk];
    end
  endgenerate
  assign done_mark = mq_mark_q[done_idx];
  assign free_any  = !(&mq_busy);

  // Read one entry for the fill path
  assign sel_key   = mq_key_q[sel_idx];
  assign sel_acc   = mq_acc_q[sel_idx];
  assign sel_user  = mq_user_q[sel_idx];
  assign sel_wait  = (mq_state_q[sel_idx] == MQ_WAIT);

  // Pick the waiting entry to send, round robin from the pointer
  // Each waiting entry is passed over by at most MQ_N - 1 others before
  // it goes out, whatever the order in which entries are allocated.
  always @* begin : b_send_pick
    integer i;
    reg [MQ_ID_W-1:0] j;
    mq_send_found = 1'b0;
    mq_send_idx   = {MQ_ID_W{1'b0}};
    for (i = MQ_N - 1; i >= 0; i = i - 1) begin
      j = i[MQ_ID_W-1:0] + mq_next_q;
      if (mq_send[j]) begin
        mq_send_found = 1'b1;
        mq_send_idx   = j;
      end
    end
  end

  // Choose the next request for the output register
  // Waiting entries go first. A new entry goes straight out when nothing
  // waits, which keeps the miss request in the cycle after stage 2.
  always @* begin : b_load
    integer p;
    mq_load = !mq_out_valid_q || mreq_ready;
    mq_load_found = mq_send_found;
    mq_load_idx = mq_send_idx;
    mq_load_new = 1'b0;
    if (!mq_load_found) begin
      for (p = NUM_PORTS - 1; p >= 0; p = p - 1) begin
        if (alloc_valid[p]) begin
          mq_load_found = 1'b1;
          mq_load_new   = 1'b1;
          mq_load_idx   = alloc_idx[p*MQ_ID_W+:MQ_ID_W];
        end
      end
    end
    mq_load = mq_load && mq_load_found;
    mq_new_send = {MQ_N{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (alloc_valid[p]) mq_new_send[alloc_idx[p*MQ_ID_W+:MQ_ID_W]] = 1'b1;
    end
  end

  // Update entry states
  always @(posedge clk or negedge rst_n) begin : b_state
    integer i;
    if (!rst_n) begin
      for (i = 0; i < MQ_N; i = i + 1) mq_state_q[i] <= MQ_FREE;
      mq_out_valid_q <= 1'b0;
      mq_next_q <= {MQ_ID_W{1'b0}};
    end else begin
      for (i = 0; i < MQ_N; i = i + 1) begin
        if (mq_new_send[i]) mq_state_q[i] <= MQ_SEND;
        if ((mq_state_q[i] == MQ_SEND) && mq_orph_q[i]) mq_state_q[i] <= MQ_FREE;
      end
      if (done_valid)
        mq_state_q[done_idx] <= (done_resend && !mq_orph_q[done_idx]) ? MQ_SEND : MQ_FREE;
      if (mq_load) mq_state_q[mq_load_idx] <= MQ_WAIT;
      if (mq_load && !mq_load_new) mq_next_q <= mq_send_idx + 1'b1;
      if (mq_load) mq_out_valid_q <= 1'b1;
      else if (mreq_ready) mq_out_valid_q <= 1'b0;
    end
  end

  // Orphan the entries that a flush leaves without a live waiter
  // The flush gates only the D inputs below. An orphan in send state frees
  // without sending, and one whose request is on mreq stays there until it is
  // taken. The output bit waits for that acceptance and falls after the fill.
  always @* begin : b_orphan
    integer i;
    for (i = 0; i < MQ_N; i = i + 1) begin
      mq_busy_next[i] = mq_busy[i] || mq_new_send[i];
      if ((mq_state_q[i] == MQ_SEND) && mq_orph_q[i]) mq_busy_next[i] = 1'b0;
      if (done_valid && (done_idx == i[MQ_ID_W-1:0]))
        mq_busy_next[i] = done_resend && !mq_orph_q[i];
      mq_wait_next[i] = ((mq_state_q[i] == MQ_WAIT) &&
                         !(done_valid && (done_idx == i[MQ_ID_W-1:0]))) ||
          (mq_load && (mq_load_idx == i[MQ_ID_W-1:0]));
      mq_held_next[i] = (mq_load && (mq_load_idx == i[MQ_ID_W-1:0])) ||
          (mq_out_valid_q && !mreq_ready && (mq_out_q[MREQ_MQID_LSB+:MQ_ID_W] == i[MQ_ID_W-1:0]));
      mq_orph_next[i] = mq_busy_next[i] && (mq_orph_q[i] || (flush_valid && !flush_live[i]));
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_orphan_q
    if (!rst_n) begin
      mq_orph_q   <= {MQ_N{1'b0}};
      mq_orphan_q <= {MQ_N{1'b0}};
    end else begin
      mq_orph_q   <= mq_orph_next;
      mq_orphan_q <= mq_orph_next & mq_wait_next & ~mq_held_next;
    end
  end

  // Mark the entries that a descriptor retires
  // Every entry compares every descriptor, an allocated entry takes its
  // slot's mark and the descriptor of its allocation cycle, and a marked
  // slot that joins an entry marks it.
  always @* begin : b_mark
    integer i;
    integer p;
    for (i = 0; i < MQ_N; i = i + 1) begin
      mq_mark_next[i] = mq_mark_q[i] || ent_match[i];
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (alloc_valid[p] && (alloc_idx[p*MQ_ID_W+:MQ_ID_W] == i[MQ_ID_W-1:0]))
          mq_mark_next[i] = alloc_match[p];
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (wait_valid[p] && wait_mark[p] && (wait_idx[p*MQ_ID_W+:MQ_ID_W] == i[MQ_ID_W-1:0]))
          mq_mark_next[i] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_mark_q
    if (!rst_n) mq_mark_q <= {MQ_N{1'b0}};
    else mq_mark_q <= mq_mark_next;
  end

  // Capture entry payloads
  always @(posedge clk) begin : b_payload
    integer p;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (alloc_valid[p]) begin
        mq_key_q[alloc_idx[p*MQ_ID_W+:MQ_ID_W]]  <= alloc_key[p*KEY_W+:KEY_W];
        mq_acc_q[alloc_idx[p*MQ_ID_W+:MQ_ID_W]]  <= alloc_acc[p*ACC_W+:ACC_W];
        mq_user_q[alloc_idx[p*MQ_ID_W+:MQ_ID_W]] <= alloc_user[p];
      end
    end
  end

  // Build the outgoing request
  always @(posedge clk) begin : b_out
    integer p;
    if (mq_load && mq_load_new) begin
      mq_out_q <= 0;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (alloc_valid[p] && (alloc_idx[p*MQ_ID_W+:MQ_ID_W] == mq_load_idx)) begin
          mq_out_q[MREQ_CTX_LSB+:CTX_W] <= alloc_key[p*KEY_W+PN_W+:CTX_W];
          mq_out_q[MREQ_VPN_LSB+:PN_W] <= alloc_key[p*KEY_W+:PN_W];
          mq_out_q[MREQ_ACC_LSB+:ACC_W] <= alloc_acc[p*ACC_W+:ACC_W];
          mq_out_q[MREQ_USER_LSB] <= alloc_user[p];
        end
      end
      mq_out_q[MREQ_CORE_LSB+:CORE_W]  <= core_id;
      mq_out_q[MREQ_MQID_LSB+:MQ_ID_W] <= mq_load_idx;
    end else if (mq_load) begin
      mq_out_q[MREQ_CTX_LSB+:CTX_W] <= mq_key_q[mq_load_idx][PN_W+:CTX_W];
      mq_out_q[MREQ_VPN_LSB+:PN_W] <= mq_key_q[mq_load_idx][0+:PN_W];
      mq_out_q[MREQ_ACC_LSB+:ACC_W] <= mq_acc_q[mq_load_idx];
      mq_out_q[MREQ_USER_LSB] <= mq_user_q[mq_load_idx];
      mq_out_q[MREQ_CORE_LSB+:CORE_W] <= core_id;
      mq_out_q[MREQ_MQID_LSB+:MQ_ID_W] <= mq_load_idx;
      mq_out_q[MREQ_MARK_LSB] <= 1'b0;
    end
  end

  // Mark the outgoing request
  // The entry's mark goes out with a match of the current cycle, so a
  // descriptor in the cycle that the crossbar takes the request is not lost.
  always @* begin : b_mreq
    mq_mreq = mq_out_q;
    mq_mreq[MREQ_MARK_LSB] = mq_mark_q[mq_out_q[MREQ_MQID_LSB+:MQ_ID_W]] || out_match;
  end

  assign mreq_valid = mq_out_valid_q;
  assign mreq = mq_mreq;

endmodule
