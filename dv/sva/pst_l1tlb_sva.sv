// L1 TLB checkers

// The answer limit is off unless the testbench defines it. The specification
// gives no fixed limit, and none at all while WALK_TIMEOUT is 0, so only an
// environment whose miss latency is known may set one.
`ifndef PST_L1_ANSWER_BOUND
`define PST_L1_ANSWER_BOUND 0
`endif

module pst_l1tlb_sva #(
    parameter NUM_PORTS = 1,
    parameter MREQ_W = 148,
    parameter MARK_LSB = 147,
    parameter ANSWER_BOUND = 0,
    parameter RAS_NUM_W = 8
) (
    input clk,
    input rst_n,
    input [NUM_PORTS-1:0] lk_req_valid,
    input [NUM_PORTS-1:0] lk_req_ready,
    input [NUM_PORTS*4-1:0] lk_req_id,
    input [NUM_PORTS-1:0] lk_rsp_valid,
    input [NUM_PORTS*4-1:0] lk_rsp_id,
    input [NUM_PORTS*2-1:0] lk_rsp_status,
    input flush_valid,
    input [NUM_PORTS-1:0] flush_ports,
    input [7:0] mq_orphan,
    input [7:0] mq_orph,
    input [NUM_PORTS*8-1:0] wait_on,
    input [NUM_PORTS-1:0] s2_to_wait,
    input [NUM_PORTS*3-1:0] s2_wait_idx,
    input [1:0] fill_status,
    input mreq_valid,
    input mreq_ready,
    input [MREQ_W-1:0] mreq,
    input notice_valid,
    input [2:0] notice_mqid,
    input fill_valid,
    input [2:0] fill_mqid,
    input fill_entry_wait,
    input fill_we,
    input fill_ao,
    input [2:0] fill_idx,
    input [7:0] mq_mark,
    input sdn_bc_valid,
    input sdn_bc_last,
    input inv_ack,
    input old_fill,
    input ras_valid,
    input [RAS_NUM_W-1:0] ras_count,
    input [NUM_PORTS-1:0] s2_replay,
    input [NUM_PORTS-1:0] s2_alloc,
    input [7:0] mq_busy,
    input [4:0] rp_count
);

  // Track outstanding lookup IDs per port
  // A flush closes every ID of its ports that is open and not answered in
  // its cycle, and marks it cancelled until the ID is accepted again.
  reg [NUM_PORTS*16-1:0] open_q;
  reg [NUM_PORTS*16-1:0] cancelled_q;
  reg [NUM_PORTS*16-1:0] fresh_q;
  integer age_q[0:NUM_PORTS*16-1];
  integer p;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      cancelled_q <= '0;
      fresh_q <= '0;
      for (i = 0; i < NUM_PORTS * 16; i = i + 1) age_q[i] <= 0;
    end else begin
      fresh_q <= '0;
      for (i = 0; i < NUM_PORTS * 16; i = i + 1) begin
        age_q[i] <= open_q[i] ? age_q[i] + 1 : 0;
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (lk_rsp_valid[p]) open_q[p*16+lk_rsp_id[p*4+:4]] <= 1'b0;
        if (flush_valid && flush_ports[p]) begin
          for (i = 0; i < 16; i = i + 1) begin
            if (open_q[p*16+i] && !(lk_rsp_valid[p] && lk_rsp_id[p*4+:4] == i)) begin
              open_q[p*16+i] <= 1'b0;
              cancelled_q[p*16+i] <= 1'b1;
              age_q[p*16+i] <= 0;
            end
          end
        end
        if (lk_req_valid[p] && lk_req_ready[p]) begin
          open_q[p*16+lk_req_id[p*4+:4]] <= 1'b1;
          cancelled_q[p*16+lk_req_id[p*4+:4]] <= 1'b0;
          fresh_q[p*16+lk_req_id[p*4+:4]] <= 1'b1;
        end
      end
    end
  end

  // No answer for a cancelled lookup
  // A reused ID is answered two cycles after its acceptance at the
  // earliest, so an answer in the cycle after it belongs to the old lookup.
  genvar gp;
  genvar gi;
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
      for (gi = 0; gi < 16; gi = gi + 1) begin : g_id
        a_no_cancelled_answer :
        assert property (@(posedge clk) disable iff (!rst_n)
            lk_rsp_valid[gp] && lk_rsp_id[gp*4+:4] == gi |->
            !cancelled_q[gp*16+gi] && !fresh_q[gp*16+gi])
        else $error("pst_l1tlb_sva: port %0d answered cancelled or new id %0d", gp, gi);
      end

      a_no_cancel_status :
      assert property (@(posedge clk) disable iff (!rst_n)
          lk_rsp_valid[gp] |-> lk_rsp_status[gp*2+:2] != 2'd3)
      else $error("pst_l1tlb_sva: port %0d answered with the cancel status", gp);

      a_no_orphan_join :
      assert property (@(posedge clk) disable iff (!rst_n)
          s2_to_wait[gp] |-> !mq_orph[s2_wait_idx[gp*3+:3]])
      else $error("pst_l1tlb_sva: port %0d joined orphaned entry %0d", gp, s2_wait_idx[gp*3+:3]);
    end
  endgenerate

  // Orphan vector
  // A bit is high only after its request was taken, falls only in the cycle
  // after the fill of its entry, and is low in every cycle after that fill.
  // An orphaned entry has no waiting slot.
  genvar ge;
  generate
    for (ge = 0; ge < 8; ge = ge + 1) begin : g_entry
      a_orphan_fall :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && !mq_orphan[ge] && $past(
          mq_orphan[ge]
      ) |-> $past(
          fill_valid && fill_mqid == ge
      ))
      else $error("pst_l1tlb_sva: orphan bit of entry %0d fell without a fill", ge);

      a_orphan_after_fill :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && $past(
          fill_valid && fill_mqid == ge
      ) |-> !mq_orphan[ge])
      else $error("pst_l1tlb_sva: orphan bit of entry %0d high after its fill", ge);

      a_orphan_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          mq_orphan[ge] |-> mq_orph[ge] && !(mreq_valid && mreq[2:0] == ge))
      else $error("pst_l1tlb_sva: orphan bit of entry %0d high before its request was taken", ge);

      a_orphan_no_waiter :
      assert property (@(posedge clk) disable iff (!rst_n)
          mq_orph[ge] |-> (wait_on & ({NUM_PORTS{8'd1}} << ge)) == '0)
      else $error("pst_l1tlb_sva: a slot waits on orphaned entry %0d", ge);
    end
  endgenerate

  // A cancel answer only for an orphan
  a_cancel_orphan_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_status == 2'd3 |-> mq_orphan[fill_mqid])
  else $error("pst_l1tlb_sva: cancel answer for entry %0d, which is not orphaned", fill_mqid);

  // Check answers against the open set
  always @(posedge clk) begin
    if (rst_n) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (lk_rsp_valid[p]) begin
          a_answer_open :
          assert (open_q[p*16+lk_rsp_id[p*4+:4]])
          else
            $error(
                "pst_l1tlb_sva: port %0d answered id %0d that is not open", p, lk_rsp_id[p*4+:4]
            );
        end
        if (lk_req_valid[p] && lk_req_ready[p]) begin
          a_id_reuse :
          assert (!open_q[p*16+lk_req_id[p*4+:4]] || (flush_valid && flush_ports[p]) ||
                  (lk_rsp_valid[p] && lk_rsp_id[p*4+:4] == lk_req_id[p*4+:4]))
          else $error("pst_l1tlb_sva: port %0d accepted open id %0d", p, lk_req_id[p*4+:4]);
        end
      end
      for (i = 0; i < NUM_PORTS * 16; i = i + 1) begin
        a_answer_bound :
        assert (ANSWER_BOUND == 0 || age_q[i] < ANSWER_BOUND)
        else
          $error(
              "pst_l1tlb_sva: port %0d id %0d unanswered for %0d cycles", i / 16, i % 16, age_q[i]
          );
      end
    end
  end

  // Reset outputs
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> lk_req_ready == '0)
  else $error("pst_l1tlb_sva: ready high in reset");

  a_rsp_reset :
  assert property (@(posedge clk) !rst_n |-> lk_rsp_valid == '0 && !mreq_valid && !inv_ack)
  else $error("pst_l1tlb_sva: valid output high in reset");

  // Miss request handshake
  // The mark may rise while the request waits, and never falls.
  wire [MREQ_W-1:0] mreq_fixed = mreq & ~({{(MREQ_W - 1) {1'b0}}, 1'b1} << MARK_LSB);

  a_mreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mreq_valid && !mreq_ready
  ) && $past(
      rst_n
  ) |-> mreq_valid && mreq_fixed == $past(
      mreq_fixed
  ) && (mreq[MARK_LSB] || !$past(
      mreq[MARK_LSB]
  )))
  else $error("pst_l1tlb_sva: miss request changed before acceptance");

  // Notice and fill pairing
  a_fill_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> $past(
      notice_valid
  ) && fill_mqid == $past(
      notice_mqid
  ))
  else $error("pst_l1tlb_sva: fill without its notice");

  a_fill_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_entry_wait)
  else $error("pst_l1tlb_sva: fill for a miss-queue entry that sent no request");

  // One acknowledgment per batch, after the last descriptor
  a_ack_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ack |-> $past(
      sdn_bc_valid && sdn_bc_last
  ))
  else $error("pst_l1tlb_sva: acknowledgment without a batch end");

  a_ack_given :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sdn_bc_valid && sdn_bc_last
  ) && $past(
      rst_n
  ) |-> inv_ack)
  else $error("pst_l1tlb_sva: batch end not acknowledged");

  a_no_old_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !old_fill)
  else $error("pst_l1tlb_sva: old fill reported");

  // Every event carries a count
  a_ras_count :
  assert property (@(posedge clk) disable iff (!rst_n) ras_valid |-> ras_count != '0)
  else $error("pst_l1tlb_sva: error event with a zero count");

  // A new miss leaves as many free entries as slots wait to replay
  integer taken;
  always @(posedge clk) begin
    if (rst_n) begin
      taken = 0;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (s2_alloc[p] && !s2_replay[p]) begin
          a_alloc_keeps_replays :
          assert ($countones(~mq_busy) - taken > rp_count)
          else
            $error(
                "pst_l1tlb_sva: port %0d new miss took one of %0d free entries with %0d replays waiting",
                p,
                $countones(
                    ~mq_busy
                ) - taken,
                rp_count
            );
        end
        if (s2_alloc[p]) taken = taken + 1;
      end
    end
  end

  // A marked entry sends a marked request
  a_mreq_marked :
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && mq_mark[mreq[2:0]] |->
      mreq[MARK_LSB])
  else $error("pst_l1tlb_sva: marked miss-queue entry %0d sent an unmarked request", mreq[2:0]);

  // No array write from a marked entry or an answer-only fill
  a_l1_no_marked_write :
  assert property (@(posedge clk) disable iff (!rst_n) fill_we |-> !fill_ao && !mq_mark[fill_idx])
  else
    $error(
        "pst_l1tlb_sva: array written from miss-queue entry %0d with mark %0d and answer-only flag %0d",
        fill_idx,
        mq_mark[fill_idx],
        fill_ao
    );

endmodule

module pst_l1_array_sva #(
    parameter ENTRIES = 32,
    parameter NUM_PORTS = 1,
    parameter TAG_W = 103,
    parameter DATA_W = 48
) (
    input clk,
    input rst_n,
    input [NUM_PORTS-1:0] s2_valid,
    input [NUM_PORTS-1:0] s2_multi,
    input [NUM_PORTS*ENTRIES-1:0] l1_hit_eff_s2,
    input [ENTRIES-1:0] l1_vld_q,
    input [ENTRIES-1:0] l1_err_s1,
    input [TAG_W-1:0] l1_tag_q[0:ENTRIES-1],
    input [DATA_W-1:0] l1_data_q[0:ENTRIES-1]
);

  integer p;
  integer i;
  integer j;
  reg dup_check_en;
  reg [1:0] size_i;
  reg [1:0] size_j;
  reg [1:0] size_max;
  reg same_ctx;
  reg same_page;

  // One hit after masking
  always @(posedge clk) begin
    if (rst_n) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (s2_valid[p] && !s2_multi[p]) begin
          a_one_hit :
          assert ($onehot0(l1_hit_eff_s2[p*ENTRIES+:ENTRIES]))
          else $error("pst_l1_array_sva: port %0d selects more than one entry", p);
        end
      end
    end
  end

  // Let a test that plants a duplicate on purpose switch the check off
  initial dup_check_en = !$test$plusargs("l1_sva_no_dup");

  // No two sound entries that one lookup could both hit
  // Only pairs with an entry whose valid bit, check result, tag or size
  // changed since the last cycle can have become duplicates, so only those
  // are compared. Every pair is compared in the first cycle after reset.
  reg check_all_q;
  reg [ENTRIES-1:0] vld_prev_q;
  reg [ENTRIES-1:0] err_prev_q;
  reg [TAG_W-1:0] tag_prev_q[0:ENTRIES-1];
  reg [1:0] size_prev_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] changed;
  integer k;

  always @(posedge clk) begin
    check_all_q <= !rst_n;
    vld_prev_q  <= l1_vld_q;
    err_prev_q  <= l1_err_s1;
    for (k = 0; k < ENTRIES; k = k + 1) begin
      tag_prev_q[k]  <= l1_tag_q[k];
      size_prev_q[k] <= l1_data_q[k][37:36];
    end
  end

  always @(posedge clk) begin
    if (rst_n && dup_check_en) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        changed[i] = check_all_q || (vld_prev_q[i] != l1_vld_q[i]) ||
            (err_prev_q[i] != l1_err_s1[i]) || (tag_prev_q[i] != l1_tag_q[i]) ||
            (size_prev_q[i] != l1_data_q[i][37:36]);
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (changed[i] && l1_vld_q[i] && !l1_err_s1[i]) begin
          for (j = 0; j < ENTRIES; j = j + 1) begin
            if (j != i && !(changed[j] && j < i) && l1_vld_q[j] && !l1_err_s1[j]) begin
              size_i = l1_data_q[i][37:36];
              size_j = l1_data_q[j][37:36];
              size_max = (size_i > size_j) ? size_i : size_j;
              same_ctx = (l1_tag_q[i][17:0] == l1_tag_q[j][17:0]) &&
                  (l1_tag_q[i][66] || l1_tag_q[j][66] ||
                   (l1_tag_q[i][65:18] == l1_tag_q[j][65:18]));
              case (size_max)
                2'd1: same_page = (l1_tag_q[i][102:76] == l1_tag_q[j][102:76]);
                2'd2: same_page = (l1_tag_q[i][102:85] == l1_tag_q[j][102:85]);
                default: same_page = (l1_tag_q[i][102:67] == l1_tag_q[j][102:67]);
              endcase
              a_no_duplicate :
              assert (!(same_ctx && same_page))
              else $error("pst_l1_array_sva: entries %0d and %0d hold one page", i, j);
            end
          end
        end
      end
    end
  end

endmodule

bind pst_l1tlb pst_l1tlb_sva #(
    .NUM_PORTS(NUM_PORTS),
    .MREQ_W(MREQ_W),
    .MARK_LSB(MREQ_MARK_LSB),
    .ANSWER_BOUND(`PST_L1_ANSWER_BOUND),
    .RAS_NUM_W(RAS_NUM_W)
) u_l1tlb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lk_req_valid(lk_req_valid),
    .lk_req_ready(lk_req_ready),
    .lk_req_id(lk_req_id),
    .lk_rsp_valid(lk_rsp_valid),
    .lk_rsp_id(lk_rsp_id),
    .lk_rsp_status(lk_rsp_status),
    .flush_valid(flush_valid),
    .flush_ports(flush_ports),
    .mq_orphan(mq_orphan),
    .mq_orph(l1_mq_orph),
    .wait_on(l1_wait_on),
    .s2_to_wait(l1_to_wait_s2),
    .s2_wait_idx(l1_wait_idx_s2),
    .fill_status(fill_rec[RREC_STATUS_LSB+:STATUS_W]),
    .mreq_valid(mreq_valid),
    .mreq_ready(mreq_ready),
    .mreq(mreq),
    .notice_valid(notice_valid),
    .notice_mqid(notice_mqid),
    .fill_valid(fill_valid),
    .fill_mqid(fill_mqid),
    .fill_entry_wait(l1_fk_wait_q),
    .fill_we(u_array.fill_we),
    .fill_ao(fill_rec[RREC_AO_LSB]),
    .fill_idx(l1_fk_idx_q),
    .mq_mark(u_missq.mq_mark_q),
    .sdn_bc_valid(sdn_bc_valid),
    .sdn_bc_last(sdn_bc_last),
    .inv_ack(inv_ack),
    .old_fill(old_fill),
    .ras_valid(ras_valid),
    .ras_count(ras_count),
    .s2_replay(l1_replay_s2),
    .s2_alloc(l1_alloc_s2),
    .mq_busy(l1_mq_busy),
    .rp_count(l1_rp_count)
);

module pst_l1_slots_sva #(
    parameter NUM_PORTS = 1
) (
    input clk,
    input rst_n,
    input [NUM_PORTS-1:0] s2_valid,
    input [NUM_PORTS-1:0] s2_replay,
    input [NUM_PORTS*3-1:0] s2_new_slot,
    input [NUM_PORTS-1:0] rp_sel,
    input [NUM_PORTS*3-1:0] rp_slot,
    input [2:0] slot_state[0:NUM_PORTS*8-1]
);

  integer p;
  integer i;

  // Number the slots in acceptance order
  integer seq_q;
  integer slot_seq_q[0:NUM_PORTS*8-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_q <= 0;
    else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (s2_valid[p] && !s2_replay[p]) slot_seq_q[p*8+s2_new_slot[p*3+:3]] <= seq_q + p;
      end
      seq_q <= seq_q + NUM_PORTS;
    end
  end

  // A replay never passes an older one
  always @(posedge clk) begin
    if (rst_n) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (rp_sel[p]) begin
          for (i = 0; i < NUM_PORTS * 8; i = i + 1) begin
            a_replay_oldest :
            assert (slot_state[i] != 3'd3 || i == p * 8 + rp_slot[p*3+:3] ||
                    slot_seq_q[i] > slot_seq_q[p*8+rp_slot[p*3+:3]])
            else $error("pst_l1_slots_sva: port %0d replay passes older slot %0d", p, i);
          end
        end
      end
    end
  end

endmodule

bind pst_l1_slots pst_l1_slots_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_l1_slots_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s2_valid(s2_valid),
    .s2_replay(s2_replay),
    .s2_new_slot(l1_new_slot_s2),
    .rp_sel(l1_rp_sel),
    .rp_slot(l1_rp_slot),
    .slot_state(l1_sl_state_q)
);

module pst_l1_missq_sva #(
    parameter MQ_N = 8
) (
    input clk,
    input rst_n,
    input [MQ_N-1:0] mq_send,
    input mq_load,
    input mq_load_new,
    input [2:0] mq_load_idx
);

  // Count the requests that leave while each entry waits to send
  integer passed_q[0:MQ_N-1];
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MQ_N; i = i + 1) passed_q[i] <= 0;
    end else begin
      for (i = 0; i < MQ_N; i = i + 1) begin
        if (!mq_send[i] || (mq_load && mq_load_idx == i)) passed_q[i] <= 0;
        else if (mq_load) passed_q[i] <= passed_q[i] + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (i = 0; i < MQ_N; i = i + 1) begin
        a_send_bound :
        assert (passed_q[i] < MQ_N)
        else $error("pst_l1_missq_sva: entry %0d passed by %0d requests", i, passed_q[i]);
      end
      if (mq_load && mq_load_new) begin
        a_new_after_waiting :
        assert (mq_send == '0)
        else $error("pst_l1_missq_sva: new request sent ahead of a waiting entry");
      end
    end
  end

endmodule

bind pst_l1_missq pst_l1_missq_sva #(
    .MQ_N(MQ_N)
) u_l1_missq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mq_send(mq_send),
    .mq_load(mq_load),
    .mq_load_new(mq_load_new),
    .mq_load_idx(mq_load_idx)
);

bind pst_l1_array pst_l1_array_sva #(
    .ENTRIES(ENTRIES),
    .NUM_PORTS(NUM_PORTS),
    .TAG_W(TAG_W),
    .DATA_W(DATA_W)
) u_l1_array_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s2_valid(s2_valid),
    .s2_multi(l1_multi_s2),
    .l1_hit_eff_s2(l1_hit_eff_s2),
    .l1_vld_q(l1_vld_q),
    .l1_err_s1(l1_err_s1),
    .l1_tag_q(l1_tag_q),
    .l1_data_q(l1_data_q)
);
