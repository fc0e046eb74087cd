// L2 slice duplicate-way check

module pst_l2_dupway_sva (
    clk,
    rst_n,
    fill_write,
    fill_way,
    fill_set,
    fill_entry,
    valid_a,
    valid_b
);

  parameter NUM_SETS = 128;
  parameter WAYS_4K = 6;
  parameter NUM_WAYS = WAYS_4K + 2;
  parameter ENT_W = 150;

  // Mode, VMID, tag ID, stage-1 root, global bit and VPN
  localparam TAG_W = 103;
  localparam SET_W = $clog2(NUM_SETS);
  localparam WAY_W = $clog2(NUM_WAYS);

  input clk;
  input rst_n;
  input fill_write;
  input [WAY_W-1:0] fill_way;
  input [SET_W-1:0] fill_set;
  input [ENT_W-1:0] fill_entry;
  input [NUM_SETS-1:0] valid_a[0:NUM_WAYS-1];
  input [NUM_SETS-1:0] valid_b[0:NUM_WAYS-1];

  // Copy the tags written into the 4 KiB ways. The RAM words are not read,
  // so that an injected flip does not make a corrupt word look like a copy.
  reg [TAG_W-1:0] shadow_q[0:WAYS_4K-1][0:NUM_SETS-1];
  reg written_q;
  reg [WAY_W-1:0] written_way_q;
  reg [SET_W-1:0] written_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_q <= 1'b0;
    else written_q <= fill_write && fill_way < WAYS_4K;
  end

  always @(posedge clk) begin
    if (fill_write && fill_way < WAYS_4K) begin
      shadow_q[fill_way][fill_set] <= fill_entry[TAG_W-1:0];
      written_way_q <= fill_way;
      written_set_q <= fill_set;
    end
  end

  // Compare the way written last cycle with the other valid ways of its set
  reg duplicate;
  reg [WAY_W-1:0] duplicate_way;

  always @* begin
    duplicate = 1'b0;
    duplicate_way = {WAY_W{1'b0}};
    if (written_q && valid_a[written_way_q][written_set_q] &&
        valid_b[written_way_q][written_set_q]) begin
      for (int w = 0; w < WAYS_4K; w++) begin
        if (w != int'(written_way_q) && valid_a[w][written_set_q] &&
            valid_b[w][written_set_q] &&
            shadow_q[w][written_set_q] == shadow_q[written_way_q][written_set_q]) begin
          duplicate = 1'b1;
          duplicate_way = WAY_W'(w);
        end
      end
    end
  end

  a_no_duplicate_way :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else
    $error(
        "%m: set %0d holds one page in 4 KiB ways %0d and %0d",
        written_set_q,
        duplicate_way,
        written_way_q
    );

endmodule

bind pst_l2slice pst_l2_dupway_sva #(
    .NUM_SETS(NUM_SETS),
    .WAYS_4K (WAYS_4K),
    .NUM_WAYS(NUM_WAYS),
    .ENT_W   (ENT_W)
) u_dupway_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fill_write(l2_fill_s0),
    .fill_way(l2_fill_way),
    .fill_set(l2_fill_set),
    .fill_entry(l2_fill_entry),
    .valid_a(l2_valid_a_q),
    .valid_b(l2_valid_b_q)
);

// L2 slice answer-only write check

module pst_l2_mark_sva (
    clk,
    rst_n,
    sreq_valid,
    sreq,
    bc_valid,
    bc_desc,
    replay_grant,
    replay_req,
    s3_valid,
    s3_replay,
    s3_req,
    s3_alloc,
    s3_merge,
    s3_park,
    alloc_idx,
    merge_idx,
    mshr_valid,
    mshr_ctx,
    wrsp_valid,
    wrsp_mshr,
    wrsp_rec,
    wreq_valid,
    wreq_ready,
    wreq,
    fill_write,
    fill_idx,
    fill_rec,
    fwd_grant,
    fwd_mshr,
    fwd_rec
);

  parameter NUM_MSHRS = 8;

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam NUM_IDS = (1 << TLB_ID_W) * (1 << MQ_ID_W);
  localparam ID_W = TLB_ID_W + MQ_ID_W;
  localparam MS_W = $clog2(NUM_MSHRS);
  localparam MARK_BIT = SREQ_MREQ_LSB + MREQ_MARK_LSB;

  input clk;
  input rst_n;
  input sreq_valid;
  input [SREQ_W-1:0] sreq;
  input bc_valid;
  input [INVD_W-1:0] bc_desc;
  input replay_grant;
  input [SREQ_W-1:0] replay_req;
  input s3_valid;
  input s3_replay;
  input [SREQ_W-1:0] s3_req;
  input s3_alloc;
  input s3_merge;
  input s3_park;
  input [MS_W-1:0] alloc_idx;
  input [MS_W-1:0] merge_idx;
  input [NUM_MSHRS-1:0] mshr_valid;
  input [CTX_W-1:0] mshr_ctx[0:NUM_MSHRS-1];
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input [RREC_W-1:0] wrsp_rec;
  input wreq_valid;
  input wreq_ready;
  input [WREQ_W-1:0] wreq;
  input fill_write;
  input [MS_W-1:0] fill_idx;
  input [RREC_W-1:0] fill_rec;
  input fwd_grant;
  input [MS_W-1:0] fwd_mshr;
  input [RREC_W-1:0] fwd_rec;

  function automatic [ID_W-1:0] id_of(input [SREQ_W-1:0] req);
    id_of = {req[SREQ_SRC_LSB+:TLB_ID_W], req[SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W]};
  endfunction

  function automatic ctx_hit(input [INVD_W-1:0] desc, input [CTX_W-1:0] ctx);
    ctx_hit = pst_inv_marks(desc, ctx[CTX_MODE_LSB+:MODE_W], ctx[CTX_VMID_LSB+:VMID_W],
                            ctx[CTX_TAGID_LSB+:TAGID_W]);
  endfunction

  // Track each request by its ID, independently of the slice's own mark
  // bits: any descriptor marks it in the input queue and in S0 to S3, and a
  // descriptor that retires its context marks it while it is parked
  logic [NUM_IDS-1:0] pipe_q;
  logic [NUM_IDS-1:0] pipe_mark_q;
  logic [NUM_IDS-1:0] parked_q;
  logic [NUM_IDS-1:0] park_mark_q;
  logic [CTX_W-1:0] ctx_q[NUM_IDS];
  logic [NUM_MSHRS-1:0] ms_mark_q;

  wire [ID_W-1:0] sreq_id = id_of(sreq);
  wire [ID_W-1:0] replay_id = id_of(replay_req);
  wire [ID_W-1:0] s3_id = id_of(s3_req);
  logic [NUM_IDS-1:0] park_mark_now;
  logic s3_mark;
  logic [NUM_MSHRS-1:0] ms_mark_now;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      park_mark_now[i] = park_mark_q[i] || (parked_q[i] && bc_valid && ctx_hit(bc_desc, ctx_q[i]));
    end
    s3_mark = pipe_mark_q[s3_id] || bc_valid;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      ms_mark_now[m] = ms_mark_q[m] || (mshr_valid[m] && bc_valid && ctx_hit(bc_desc, mshr_ctx[m]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q <= '0;
      pipe_mark_q <= '0;
      parked_q <= '0;
      park_mark_q <= '0;
      ms_mark_q <= '0;
    end else begin
      park_mark_q <= park_mark_now;
      ms_mark_q   <= ms_mark_now;
      for (int i = 0; i < NUM_IDS; i++) begin
        if (pipe_q[i] && bc_valid) pipe_mark_q[i] <= 1'b1;
      end

      // Leave S3 as a hit, into an MSHR or into the park queue
      if (s3_valid) begin
        pipe_q[s3_id] <= 1'b0;
        if (s3_park && !s3_replay) begin
          parked_q[s3_id] <= 1'b1;
          park_mark_q[s3_id] <= s3_mark;
        end
        if (s3_replay && !s3_park) parked_q[s3_id] <= 1'b0;
        if (s3_alloc) ms_mark_q[alloc_idx] <= s3_mark;
        if (s3_merge) ms_mark_q[merge_idx] <= ms_mark_now[merge_idx] || s3_mark;
      end

      // Enter S0 from the park queue, or arrive from the crossbar
      if (replay_grant) begin
        pipe_q[replay_id] <= 1'b1;
        pipe_mark_q[replay_id] <= park_mark_now[replay_id] || bc_valid;
      end
      if (sreq_valid) begin
        pipe_q[sreq_id] <= 1'b1;
        pipe_mark_q[sreq_id] <= sreq[MARK_BIT] || bc_valid;
      end

      // A walk result with the answer-only flag marks its MSHR
      if (wrsp_valid && wrsp_rec[RREC_AO_LSB]) ms_mark_q[wrsp_mshr[MS_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sreq_valid) ctx_q[sreq_id] <= sreq[SREQ_MREQ_LSB+MREQ_CTX_LSB+:CTX_W];
  end

  // No array write from a marked MSHR or from an answer-only walk result
  a_l2_no_marked_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_write |-> !ms_mark_now[fill_idx] && !fill_rec[RREC_AO_LSB])
  else $error("%m: MSHR %0d writes the array although it is answer-only", fill_idx);

  // The walk request and the forwarded result carry the MSHR's mark
  wire [MS_W-1:0] wreq_idx = wreq[MREQ_MQID_LSB+:MS_W];

  a_l2_wreq_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      wreq_valid && wreq_ready && ms_mark_now[wreq_idx] |-> wreq[MREQ_MARK_LSB]);
  a_l2_fwd_ao :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_grant && ms_mark_q[fwd_mshr] &&
      fwd_rec[RREC_STATUS_LSB+:STATUS_W] != STATUS_CANCELLED |-> fwd_rec[RREC_AO_LSB]);

endmodule

bind pst_l2slice pst_l2_mark_sva #(
    .NUM_MSHRS(NUM_MSHRS)
) u_mark_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sreq_valid(sreq_valid),
    .sreq(sreq),
    .bc_valid(sdn_bc_valid),
    .bc_desc(sdn_bc_desc),
    .replay_grant(l2_replay_s0),
    .replay_req(ms_replay_req),
    .s3_valid(l2_lk_s3),
    .s3_replay(l2_replay_s3),
    .s3_req(l2_req_s3),
    .s3_alloc(u_mshr.s3_alloc),
    .s3_merge(u_mshr.s3_merge),
    .s3_park(u_mshr.s3_park),
    .alloc_idx(u_mshr.ms_free_idx),
    .merge_idx(u_mshr.ms_match_idx),
    .mshr_valid(u_mshr.ms_valid_q),
    .mshr_ctx(u_mshr.ms_ctx_q),
    .wrsp_valid(u_mshr.rsp_take),
    .wrsp_mshr(wrsp_mshr),
    .wrsp_rec(wrsp_rec),
    .wreq_valid(wreq_valid),
    .wreq_ready(wreq_ready),
    .wreq(wreq),
    .fill_write(l2_fill_s0),
    .fill_idx(u_mshr.fl_idx_q),
    .fill_rec(ms_fill_rec),
    .fwd_grant(l2_fwd_fire),
    .fwd_mshr(u_mshr.wt_mshr_q[u_mshr.fwd_idx_q]),
    .fwd_rec(ms_fwd_rec)
);
