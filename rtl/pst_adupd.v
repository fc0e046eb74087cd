// Accessed and dirty bit update engine

module pst_adupd (
    clk,
    rst_n,
    walk_valid,
    walk_ready,
    walk_ctx,
    walk_addr,
    walk_expect,
    walk_set,
    walk_host,
    rsp_valid,
    rsp_ctx,
    rsp_status,
    walk_stale,
    cancel_valid,
    cancel_ctx,
    csr_retry_limit,
    xrd_valid,
    xrd_ready,
    xrd_ctx,
    xrd_addr,
    xrd_rsp_valid,
    xrd_rsp_ctx,
    xrd_rsp_data,
    xrd_rsp_resp,
    xwr_valid,
    xwr_ready,
    xwr_ctx,
    xwr_addr,
    xwr_data,
    xwr_rsp_valid,
    xwr_rsp_ctx,
    xwr_rsp_resp,
    xrel_valid,
    xrel_ctx
);

  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"

  // Pair states of a context
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_RD_REQ = 3'd1;
  localparam [ST_W-1:0] ST_RD_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_WR_REQ = 3'd3;
  localparam [ST_W-1:0] ST_WR_WAIT = 3'd4;
  localparam [ST_W-1:0] ST_REL = 3'd5;
  localparam [ST_W-1:0] ST_RSP = 3'd6;

  input clk;
  input rst_n;

  // Walker requests and answers
  input walk_valid;
  output walk_ready;
  input [WCTX_W-1:0] walk_ctx;
  input [PA_W-1:0] walk_addr;
  input [DESC_W-1:0] walk_expect;
  input [DESC_W-1:0] walk_set;
  input walk_host;
  output rsp_valid;
  output [WCTX_W-1:0] rsp_ctx;
  output [AD_ST_W-1:0] rsp_status;
  input [NUM_WALKERS-1:0] walk_stale;
  input cancel_valid;
  input [WCTX_W-1:0] cancel_ctx;
  input [CSR_RETRY_W-1:0] csr_retry_limit;

  // Memory port
  output xrd_valid;
  input xrd_ready;
  output [WCTX_W-1:0] xrd_ctx;
  output [PA_W-1:0] xrd_addr;
  input xrd_rsp_valid;
  input [WCTX_W-1:0] xrd_rsp_ctx;
  input [DESC_W-1:0] xrd_rsp_data;
  input [1:0] xrd_rsp_resp;
  output xwr_valid;
  input xwr_ready;
  output [WCTX_W-1:0] xwr_ctx;
  output [PA_W-1:0] xwr_addr;
  output [DESC_W-1:0] xwr_data;
  input xwr_rsp_valid;
  input [WCTX_W-1:0] xwr_rsp_ctx;
  input [1:0] xwr_rsp_resp;
  output xrel_valid;
  output [WCTX_W-1:0] xrel_ctx;

  // Per-context pair state
  reg [NUM_WALKERS*ST_W-1:0] ad_state;
  reg [NUM_WALKERS*PA_W-1:0] ad_addr;
  reg [NUM_WALKERS*DESC_W-1:0] ad_expect;
  reg [NUM_WALKERS*DESC_W-1:0] ad_set;
  reg [NUM_WALKERS*3-1:0] ad_rbits;
  reg [NUM_WALKERS-1:0] ad_host;
  reg [NUM_WALKERS*CSR_RETRY_W-1:0] ad_retries;
  reg [NUM_WALKERS*AD_ST_W-1:0] ad_status;

  // Arbitration pointers and registered outputs
  reg [WCTX_W-1:0] ad_rd_ptr;
  reg [WCTX_W-1:0] ad_wr_ptr;
  reg [WCTX_W-1:0] ad_rsp_ptr;
  reg ad_ready_en;
  reg ad_rsp_valid;
  reg [WCTX_W-1:0] ad_rsp_ctx;
  reg [AD_ST_W-1:0] ad_rsp_status;
  reg ad_xrel_valid;
  reg [WCTX_W-1:0] ad_xrel_ctx;

  integer req_ctx;
  integer fsm_ctx;
  integer load_ctx;

  // Pick the first requester at or after the pointer
  function automatic [WCTX_W:0] ad_pick;
    input [NUM_WALKERS-1:0] req;
    input [WCTX_W-1:0] ptr;
    integer k;
    integer idx;
    begin
      ad_pick = {(WCTX_W + 1) {1'b0}};
      for (k = NUM_WALKERS - 1; k >= 0; k = k - 1) begin
        idx = {{(32 - WCTX_W) {1'b0}}, ptr};
        idx = idx + k;
        if (idx >= NUM_WALKERS) idx = idx - NUM_WALKERS;
        if (req[idx]) ad_pick = {1'b1, idx[WCTX_W-1:0]};
      end
    end
  endfunction

  // Advance a pointer past a grant
  function automatic [WCTX_W-1:0] ad_next;
    input [WCTX_W-1:0] sel;
    begin
      if ({1'b0, sel} == NUM_WALKERS - 1) ad_next = {WCTX_W{1'b0}};
      else ad_next = sel + 1'b1;
    end
  endfunction

  // A write follows only a read that matched the walk's value outside A, D
  // and AF, so the read value is rebuilt from the expected value and the
  // three read bits instead of being stored whole.
  function automatic [DESC_W-1:0] ad_write_value;
    input [DESC_W-1:0] expect_value;
    input [2:0] read_bits;
    input [DESC_W-1:0] set_bits;
    reg [DESC_W-1:0] value;
    begin
      value = expect_value;
      value[GD_A] = read_bits[0];
      value[GD_D] = read_bits[1];
      value[HD_AF] = read_bits[2];
      ad_write_value = value | set_bits;
    end
  endfunction

  // Collect requests per context
  reg [NUM_WALKERS-1:0] ad_rd_req;
  reg [NUM_WALKERS-1:0] ad_wr_req;
  reg [NUM_WALKERS-1:0] ad_rel_req;
  reg [NUM_WALKERS-1:0] ad_rsp_req;

  always @* begin
    for (req_ctx = 0; req_ctx < NUM_WALKERS; req_ctx = req_ctx + 1) begin
      ad_rd_req[req_ctx]  = (ad_state[req_ctx*ST_W+:ST_W] == ST_RD_REQ) && !walk_stale[req_ctx];
      ad_wr_req[req_ctx]  = (ad_state[req_ctx*ST_W+:ST_W] == ST_WR_REQ) && !walk_stale[req_ctx];
      ad_rel_req[req_ctx] = (ad_state[req_ctx*ST_W+:ST_W] == ST_REL);
      ad_rsp_req[req_ctx] = (ad_state[req_ctx*ST_W+:ST_W] == ST_RSP);
    end
  end

  wire [  WCTX_W:0] ad_rd_pick = ad_pick(ad_rd_req, ad_rd_ptr);
  wire [  WCTX_W:0] ad_wr_pick = ad_pick(ad_wr_req, ad_wr_ptr);
  wire [  WCTX_W:0] ad_rel_pick = ad_pick(ad_rel_req, ad_rsp_ptr);
  wire [  WCTX_W:0] ad_rsp_pick = ad_pick(ad_rsp_req, ad_rsp_ptr);
  wire [WCTX_W-1:0] ad_rd_sel = ad_rd_pick[WCTX_W-1:0];
  wire [WCTX_W-1:0] ad_wr_sel = ad_wr_pick[WCTX_W-1:0];
  wire [WCTX_W-1:0] ad_rel_sel = ad_rel_pick[WCTX_W-1:0];
  wire [WCTX_W-1:0] ad_rsp_sel = ad_rsp_pick[WCTX_W-1:0];

  // Issue exclusive reads and writes
  assign xrd_valid = ad_rd_pick[WCTX_W];
  assign xrd_ctx = ad_rd_sel;
  assign xrd_addr = ad_addr[ad_rd_sel*PA_W+:PA_W];
  assign xwr_valid = ad_wr_pick[WCTX_W];
  assign xwr_ctx = ad_wr_sel;
  assign xwr_addr = ad_addr[ad_wr_sel*PA_W+:PA_W];
  assign xwr_data = ad_write_value(
      ad_expect[ad_wr_sel*DESC_W+:DESC_W],
      ad_rbits[ad_wr_sel*3+:3],
      ad_set[ad_wr_sel*DESC_W+:DESC_W]
  );
  wire ad_xrd_fire = xrd_valid && xrd_ready;
  wire ad_xwr_fire = xwr_valid && xwr_ready;

  // Accept a walker request
  assign walk_ready = ad_ready_en && (ad_state[walk_ctx*ST_W+:ST_W] == ST_IDLE);
  wire ad_walk_fire = walk_valid && walk_ready;

  // Check the exclusive read
  wire [DESC_W-1:0] ad_chk_expect = ad_expect[xrd_rsp_ctx*DESC_W+:DESC_W];
  wire [DESC_W-1:0] ad_chk_mask = ad_host[xrd_rsp_ctx] ? ~(64'd1 << HD_AF) :
      ~((64'd1 << GD_A) | (64'd1 << GD_D));
  wire ad_chk_same = ((xrd_rsp_data ^ ad_chk_expect) & ad_chk_mask) == {DESC_W{1'b0}};

  // Data errors come first, because the data of an error beat means nothing.
  reg [AD_ST_W-1:0] ad_rd_status;
  reg ad_rd_ok;

  always @* begin
    ad_rd_ok = 1'b0;
    ad_rd_status = AD_ST_DONE;
    if (xrd_rsp_resp[1]) begin
      ad_rd_status = AD_ST_POISON;
    end else if (xrd_rsp_resp != AXI_EXOKAY) begin
      ad_rd_status = AD_ST_NO_EXCL;
    end else if (!ad_chk_same) begin
      ad_rd_status = AD_ST_CHANGED;
    end else begin
      ad_rd_ok = 1'b1;
    end
  end

  // Check the exclusive write response
  wire [CSR_RETRY_W-1:0] ad_wr_retries = ad_retries[xwr_rsp_ctx*CSR_RETRY_W+:CSR_RETRY_W];
  wire ad_wr_exhausted = (ad_wr_retries >= csr_retry_limit);

  // Step the context state machines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_state   <= {(NUM_WALKERS * ST_W) {1'b0}};
      ad_retries <= {(NUM_WALKERS * CSR_RETRY_W) {1'b0}};
      ad_status  <= {(NUM_WALKERS * AD_ST_W) {1'b0}};
      ad_host    <= {NUM_WALKERS{1'b0}};
    end else begin
      for (fsm_ctx = 0; fsm_ctx < NUM_WALKERS; fsm_ctx = fsm_ctx + 1) begin
        if (cancel_valid && cancel_ctx == fsm_ctx[WCTX_W-1:0]) begin
          ad_state[fsm_ctx*ST_W+:ST_W] <= ST_IDLE;
        end else begin
          case (ad_state[fsm_ctx*ST_W+:ST_W])
            ST_IDLE: begin
              if (ad_walk_fire && walk_ctx == fsm_ctx[WCTX_W-1:0]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RD_REQ;
                ad_retries[fsm_ctx*CSR_RETRY_W+:CSR_RETRY_W] <= {CSR_RETRY_W{1'b0}};
                ad_host[fsm_ctx] <= walk_host;
              end
            end
            ST_RD_REQ: begin
              if (walk_stale[fsm_ctx]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RSP;
                ad_status[fsm_ctx*AD_ST_W+:AD_ST_W] <= AD_ST_ABORTED;
              end else if (ad_xrd_fire && ad_rd_sel == fsm_ctx[WCTX_W-1:0]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RD_WAIT;
              end
            end
            ST_RD_WAIT: begin
              if (xrd_rsp_valid && xrd_rsp_ctx == fsm_ctx[WCTX_W-1:0]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ad_rd_ok ? ST_WR_REQ : ST_REL;
                ad_status[fsm_ctx*AD_ST_W+:AD_ST_W] <= ad_rd_status;
              end
            end
            ST_WR_REQ: begin
              if (walk_stale[fsm_ctx]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_REL;
                ad_status[fsm_ctx*AD_ST_W+:AD_ST_W] <= AD_ST_ABORTED;
              end else if (ad_xwr_fire && ad_wr_sel == fsm_ctx[WCTX_W-1:0]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_WR_WAIT;
              end
            end
            ST_WR_WAIT: begin
              if (xwr_rsp_valid && xwr_rsp_ctx == fsm_ctx[WCTX_W-1:0]) begin
                if (xwr_rsp_resp == AXI_EXOKAY) begin
                  ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RSP;
                  ad_status[fsm_ctx*AD_ST_W+:AD_ST_W] <= AD_ST_DONE;
                end else if (xwr_rsp_resp[1]) begin
                  ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RSP;
                  ad_status[fsm_ctx*AD_ST_W+:AD_ST_W] <= AD_ST_POISON;
                end else if (ad_wr_exhausted) begin
                  ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RSP;
                  ad_status[fsm_ctx*AD_ST_W+:AD_ST_W] <= AD_ST_RETRY;
                end else begin
                  ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RD_REQ;
                  ad_retries[fsm_ctx*CSR_RETRY_W+:CSR_RETRY_W] <= ad_wr_retries + 1'b1;
                end
              end
            end
            ST_REL: begin
              if (ad_rel_pick[WCTX_W] && ad_rel_sel == fsm_ctx[WCTX_W-1:0]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_RSP;
              end
            end
            ST_RSP: begin
              if (ad_rsp_pick[WCTX_W] && ad_rsp_sel == fsm_ctx[WCTX_W-1:0]) begin
                ad_state[fsm_ctx*ST_W+:ST_W] <= ST_IDLE;
              end
            end
            default: ad_state[fsm_ctx*ST_W+:ST_W] <= ST_IDLE;
          endcase
        end
      end
    end
  end

  // Capture the request payload
  always @(posedge clk) begin
    for (load_ctx = 0; load_ctx < NUM_WALKERS; load_ctx = load_ctx + 1) begin
      if (ad_walk_fire && walk_ctx == load_ctx[WCTX_W-1:0]) begin
        ad_addr[load_ctx*PA_W+:PA_W] <= walk_addr;
        ad_expect[load_ctx*DESC_W+:DESC_W] <= walk_expect;
        ad_set[load_ctx*DESC_W+:DESC_W] <= walk_set;
      end
      if (xrd_rsp_valid && xrd_rsp_ctx == load_ctx[WCTX_W-1:0]) begin
        ad_rbits[load_ctx*3+:3] <= {xrd_rsp_data[HD_AF], xrd_rsp_data[GD_D], xrd_rsp_data[GD_A]};
      end
    end
  end

  // Send releases and answers
  wire ad_cancel_rel = cancel_valid && (cancel_ctx == ad_rel_sel);
  wire ad_cancel_rsp = cancel_valid && (cancel_ctx == ad_rsp_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_ready_en <= 1'b0;
      ad_rd_ptr <= {WCTX_W{1'b0}};
      ad_wr_ptr <= {WCTX_W{1'b0}};
      ad_rsp_ptr <= {WCTX_W{1'b0}};
      ad_rsp_valid <= 1'b0;
      ad_rsp_ctx <= {WCTX_W{1'b0}};
      ad_rsp_status <= AD_ST_DONE;
      ad_xrel_valid <= 1'b0;
      ad_xrel_ctx <= {WCTX_W{1'b0}};
    end else begin
      ad_ready_en <= 1'b1;
      if (ad_xrd_fire) ad_rd_ptr <= ad_next(ad_rd_sel);
      if (ad_xwr_fire) ad_wr_ptr <= ad_next(ad_wr_sel);
      if (ad_rsp_pick[WCTX_W]) ad_rsp_ptr <= ad_next(ad_rsp_sel);
      ad_rsp_valid  <= ad_rsp_pick[WCTX_W] && !ad_cancel_rsp;
      ad_rsp_ctx    <= ad_rsp_sel;
      ad_rsp_status <= ad_status[ad_rsp_sel*AD_ST_W+:AD_ST_W];
      ad_xrel_valid <= ad_rel_pick[WCTX_W] && !ad_cancel_rel;
      ad_xrel_ctx   <= ad_rel_sel;
    end
  end

  assign rsp_valid  = ad_rsp_valid;
  assign rsp_ctx    = ad_rsp_ctx;
  assign rsp_status = ad_rsp_status;
  assign xrel_valid = ad_xrel_valid;
  assign xrel_ctx   = ad_xrel_ctx;

endmodule
