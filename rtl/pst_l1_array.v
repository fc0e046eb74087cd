// L1 TLB entry array

module pst_l1_array (
    clk,
    rst_n,
    s1_valid,
    s1_vpn,
    s1_ctx,
    s1_acc,
    s1_user,
    s1_hit_vec,
    s1_ok_vec,
    s2_valid,
    s2_hit_vec,
    s2_ok_vec,
    s2_hit,
    s2_kill,
    s2_multi,
    s2_data,
    chk_vec,
    inv_valid,
    inv_desc,
    fill_we,
    fill_tag,
    fill_data,
    fill_undo
);
  parameter ENTRIES = 32;
  parameter NUM_PORTS = 1;
  `include "pst_defs.vh"
  // Coverage functions ignore the descriptor fields that their type does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "pst_inv_match.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag {vpn, global, stage-1 root, tag ID, VMID, mode}
  localparam T_MODE_LSB = 0;
  localparam T_VMID_LSB = T_MODE_LSB + MODE_W;
  localparam T_TAGID_LSB = T_VMID_LSB + VMID_W;
  localparam T_ROOT_LSB = T_TAGID_LSB + TAGID_W;
  localparam T_GLOBAL = T_ROOT_LSB + PN_W;
  localparam T_VPN_LSB = T_GLOBAL + 1;
  localparam TAG_W = T_VPN_LSB + PN_W;

  // Data {dirty, memtype, perm, gsize, size, ppn}
  localparam D_PPN_LSB = 0;
  localparam D_SIZE_LSB = D_PPN_LSB + PN_W;
  localparam D_GSIZE_LSB = D_SIZE_LSB + SIZE_W;
  localparam D_PERM_LSB = D_GSIZE_LSB + SIZE_W;
  localparam D_MT_LSB = D_PERM_LSB + PERM_W;
  localparam D_DIRTY = D_MT_LSB + MT_W;
  localparam DATA_W = D_DIRTY + 1;

  localparam IDX_W = (ENTRIES > 32) ? 6 : 5;

  input clk;
  input rst_n;
  input [NUM_PORTS-1:0] s1_valid;
  input [NUM_PORTS*PN_W-1:0] s1_vpn;
  input [NUM_PORTS*CTX_W-1:0] s1_ctx;
  input [NUM_PORTS*ACC_W-1:0] s1_acc;
  input [NUM_PORTS-1:0] s1_user;
  output [NUM_PORTS*ENTRIES-1:0] s1_hit_vec;
  output [NUM_PORTS*ENTRIES-1:0] s1_ok_vec;
  input [NUM_PORTS-1:0] s2_valid;
  input [NUM_PORTS*ENTRIES-1:0] s2_hit_vec;
  input [NUM_PORTS*ENTRIES-1:0] s2_ok_vec;
  output [NUM_PORTS-1:0] s2_hit;
  output [NUM_PORTS-1:0] s2_kill;
  output [NUM_PORTS-1:0] s2_multi;
  output [NUM_PORTS*DATA_W-1:0] s2_data;
  output [ENTRIES-1:0] chk_vec;
  input inv_valid;
  input [INVD_W-1:0] inv_desc;
  input fill_we;
  input [TAG_W-1:0] fill_tag;
  input [DATA_W-1:0] fill_data;
  input fill_undo;

  // Entry storage, reached by name from the testbench fault injector
  reg [TAG_W-1:0] l1_tag_q[0:ENTRIES-1];
  reg [DATA_W-1:0] l1_data_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] l1_par_q;
  reg [ENTRIES-1:0] l1_vld_q;
  reg [ENTRIES-1:0] l1_vld_dup_q;
  reg [ENTRIES-1:0] l1_used_q;
  reg [ENTRIES-1:0] l1_chg_q;
  reg [IDX_W-1:0] l1_last_victim_q;

  reg [NUM_PORTS*ENTRIES-1:0] l1_hit_s1;
  reg [NUM_PORTS*ENTRIES-1:0] l1_ok_s1;
  reg [ENTRIES-1:0] l1_err_s1;
  reg [ENTRIES-1:0] l1_inv_now;
  reg [ENTRIES-1:0] l1_overlap;
  reg [NUM_PORTS*ENTRIES-1:0] l1_hit_eff_s2;
  reg [NUM_PORTS*ENTRIES-1:0] l1_ok_eff_s2;
  reg [NUM_PORTS-1:0] l1_hit_s2;
  reg [NUM_PORTS-1:0] l1_kill_s2;
  reg [NUM_PORTS-1:0] l1_multi_s2;
  reg [NUM_PORTS*DATA_W-1:0] l1_data_s2;
  reg [ENTRIES-1:0] l1_multi_clr;
  reg [ENTRIES-1:0] l1_used_set;
  reg [IDX_W-1:0] l1_victim;
  reg [ENTRIES-1:0] l1_clear;
  reg [ENTRIES-1:0] l1_chk_clear;
  reg [ENTRIES-1:0] l1_used_next;

  wire [SIZE_W-1:0] fill_size = fill_data[D_SIZE_LSB+:SIZE_W];
  wire [PN_W-1:0] fill_vpn = fill_tag[T_VPN_LSB+:PN_W];


  // At least two bits set, as a shallow tree of 8-bit groups
  function automatic two_or_more;
    input [ENTRIES-1:0] vec;
    reg [7:0] group_any;
    integer g;
    integer a;
    integer b;
    begin
      two_or_more = 1'b0;
      group_any   = 8'd0;
      for (g = 0; g < 8; g = g + 1) begin
        for (a = 0; a < 8; a = a + 1) begin
          if (g * 8 + a < ENTRIES) begin
            group_any[g] = group_any[g] | vec[g*8+a];
            for (b = a + 1; b < 8; b = b + 1) begin
              if (g * 8 + b < ENTRIES) two_or_more = two_or_more | (vec[g*8+a] & vec[g*8+b]);
            end
          end
        end
      end
      for (a = 0; a < 8; a = a + 1) begin
        for (b = a + 1; b < 8; b = b + 1) begin
          two_or_more = two_or_more | (group_any[a] & group_any[b]);
        end
      end
    end
  endfunction

  // Access check against an entry
  `include "pst_access.vh"

  function automatic [SIZE_W-1:0] size_max;
    input [SIZE_W-1:0] a;
    input [SIZE_W-1:0] b;
    begin
      size_max = (a > b) ? a : b;
    end
  endfunction

  // Compare, parity and shootdown match
  // The access check of every entry is made here too, so stage 2 finds a
  // usable hit with an OR of the vector and not through the data select.
  always @* begin : b_compare
    integer i;
    integer p;
    l1_hit_s1  = {NUM_PORTS * ENTRIES{1'b0}};
    l1_ok_s1   = {NUM_PORTS * ENTRIES{1'b0}};
    l1_err_s1  = {ENTRIES{1'b0}};
    l1_inv_now = {ENTRIES{1'b0}};
    l1_overlap = {ENTRIES{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l1_err_s1[i] = (l1_vld_q[i] ^ l1_vld_dup_q[i]) ||
          (l1_vld_q[i] && (^{l1_vld_q[i], l1_tag_q[i], l1_data_q[i], l1_par_q[i]}));
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        l1_hit_s1[p*ENTRIES+i] = l1_vld_q[i] && l1_vld_dup_q[i] && !l1_err_s1[i] &&
            (l1_tag_q[i][T_MODE_LSB+:MODE_W] == s1_ctx[p*CTX_W+CTX_MODE_LSB+:MODE_W]) &&
            (l1_tag_q[i][T_VMID_LSB+:VMID_W] == s1_ctx[p*CTX_W+CTX_VMID_LSB+:VMID_W]) &&
            (l1_tag_q[i][T_GLOBAL] ||
             ((l1_tag_q[i][T_TAGID_LSB+:TAGID_W] == s1_ctx[p*CTX_W+CTX_TAGID_LSB+:TAGID_W]) &&
              (l1_tag_q[i][T_ROOT_LSB+:PN_W] == s1_ctx[p*CTX_W+CTX_S1ROOT_LSB+:PN_W]))) &&
            pst_page_in(s1_vpn[p*PN_W+:PN_W], l1_tag_q[i][T_VPN_LSB+:PN_W],
                        l1_data_q[i][D_SIZE_LSB+:SIZE_W]);
        l1_ok_s1[p*ENTRIES+i] = perm_ok(
          s1_acc[p*ACC_W+:ACC_W],
          s1_user[p],
          l1_data_q[i][D_PERM_LSB+:PERM_W],
          l1_data_q[i][D_DIRTY]
        );
      end
      l1_inv_now[i] = inv_valid && l1_vld_q[i] && pst_inv_covers_tlb(
        inv_desc,
        l1_tag_q[i][T_MODE_LSB+:MODE_W],
        l1_tag_q[i][T_VMID_LSB+:VMID_W],
        l1_tag_q[i][T_TAGID_LSB+:TAGID_W],
        l1_tag_q[i][T_GLOBAL],
        l1_tag_q[i][T_VPN_LSB+:PN_W],
        l1_data_q[i][D_GSIZE_LSB+:SIZE_W]
      );
      l1_overlap[i] = fill_we && l1_vld_q[i] &&
          (l1_tag_q[i][T_MODE_LSB+:MODE_W] == fill_tag[T_MODE_LSB+:MODE_W]) &&
          (l1_tag_q[i][T_VMID_LSB+:VMID_W] == fill_tag[T_VMID_LSB+:VMID_W]) &&
          (l1_tag_q[i][T_GLOBAL] || fill_tag[T_GLOBAL] ||
           ((l1_tag_q[i][T_TAGID_LSB+:TAGID_W] == fill_tag[T_TAGID_LSB+:TAGID_W]) &&
            (l1_tag_q[i][T_ROOT_LSB+:PN_W] == fill_tag[T_ROOT_LSB+:PN_W]))) &&
          pst_page_in(
        fill_vpn,
        l1_tag_q[i][T_VPN_LSB+:PN_W],
        size_max(
          l1_data_q[i][D_SIZE_LSB+:SIZE_W], fill_size)
      );
    end
  end

  assign s1_hit_vec = l1_hit_s1;
  assign s1_ok_vec  = l1_ok_s1 & l1_hit_s1;

  // Select the hit entry
  // An entry written or cleared since the stage-1 read is dropped from the
  // hit. A descriptor arriving now only kills the response, because its
  // match is too late for the miss routing that follows the hit.
  always @* begin : b_select
    integer i;
    integer p;
    l1_hit_eff_s2 = {NUM_PORTS * ENTRIES{1'b0}};
    l1_ok_eff_s2 = {NUM_PORTS * ENTRIES{1'b0}};
    l1_hit_s2 = {NUM_PORTS{1'b0}};
    l1_kill_s2 = {NUM_PORTS{1'b0}};
    l1_multi_s2 = {NUM_PORTS{1'b0}};
    l1_data_s2 = {NUM_PORTS * DATA_W{1'b0}};
    l1_multi_clr = {ENTRIES{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      l1_multi_s2[p] = s2_valid[p] && two_or_more(s2_hit_vec[p*ENTRIES+:ENTRIES]);
      l1_hit_eff_s2[p*ENTRIES+:ENTRIES] = s2_hit_vec[p*ENTRIES+:ENTRIES] & ~l1_chg_q;
      l1_ok_eff_s2[p*ENTRIES+:ENTRIES] = s2_ok_vec[p*ENTRIES+:ENTRIES] & ~l1_chg_q;
      l1_hit_s2[p] = s2_valid[p] && !l1_multi_s2[p] && (l1_ok_eff_s2[p*ENTRIES+:ENTRIES] != 0);
      l1_kill_s2[p] = ((l1_ok_eff_s2[p*ENTRIES+:ENTRIES] & l1_inv_now) != 0);
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (l1_hit_eff_s2[p*ENTRIES+i])
          l1_data_s2[p*DATA_W+:DATA_W] = l1_data_s2[p*DATA_W+:DATA_W] | l1_data_q[i];
      end
      if (l1_multi_s2[p]) l1_multi_clr = l1_multi_clr | s2_hit_vec[p*ENTRIES+:ENTRIES];
    end
  end

  assign s2_hit   = l1_hit_s2;
  assign s2_kill  = l1_kill_s2;
  assign s2_multi = l1_multi_s2;
  assign s2_data  = l1_data_s2;

  // Pick the fill victim, invalid entries first
  always @* begin : b_victim
    integer i;
    l1_victim = {IDX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!l1_used_q[i]) begin
        l1_victim = i[IDX_W-1:0];
      end
    end
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!l1_vld_q[i]) begin
        l1_victim = i[IDX_W-1:0];
      end
    end
  end

  // Collect the clears and the next used bits
  // Every entry that a check clears is reported once. An entry that a
  // multi-hit names but that is already invalid is not counted.
  always @* begin : b_clear
    integer p;
    l1_used_set = {ENTRIES{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (l1_hit_s2[p]) l1_used_set = l1_used_set | l1_ok_eff_s2[p*ENTRIES+:ENTRIES];
    end
    l1_chk_clear = l1_multi_clr & l1_vld_q;
    if (|s1_valid) l1_chk_clear = l1_chk_clear | l1_err_s1;
    l1_clear = l1_inv_now | l1_overlap | l1_multi_clr | l1_chk_clear;
    // Remove last cycle's fill when its late verdict says so. The changed
    // flag then drops any stage-2 hit read from it in between.
    if (fill_undo) l1_clear[l1_last_victim_q] = 1'b1;
    l1_used_next = l1_used_q | l1_used_set;
    if (fill_we) l1_used_next[l1_victim] = 1'b1;
    if (&l1_used_next) begin
      l1_used_next = l1_used_set;
      if (fill_we) l1_used_next[l1_victim] = 1'b1;
    end
  end

  // Update valid, used and changed flags
  always @(posedge clk or negedge rst_n) begin : b_flags
    integer i;
    if (!rst_n) begin
      l1_vld_q <= {ENTRIES{1'b0}};
      l1_vld_dup_q <= {ENTRIES{1'b0}};
      l1_used_q <= {ENTRIES{1'b0}};
      l1_chg_q <= {ENTRIES{1'b0}};
      l1_par_q <= {ENTRIES{1'b0}};
      l1_last_victim_q <= {IDX_W{1'b0}};
    end else begin
      l1_chg_q <= l1_clear;
      if (fill_we) l1_last_victim_q <= l1_victim;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (l1_clear[i] && l1_vld_q[i]) l1_par_q[i] <= ~l1_par_q[i];
        if (l1_clear[i]) begin
          l1_vld_q[i] <= 1'b0;
          l1_vld_dup_q[i] <= 1'b0;
        end
      end
      if (fill_we) begin
        l1_vld_q[l1_victim] <= 1'b1;
        l1_vld_dup_q[l1_victim] <= 1'b1;
        l1_par_q[l1_victim] <= ^{1'b1, fill_tag, fill_data};
        l1_chg_q[l1_victim] <= 1'b1;
      end
      l1_used_q <= l1_used_next;
    end
  end

  assign chk_vec = l1_chk_clear;

  // Write the fill payload
  always @(posedge clk) begin : b_payload
    if (fill_we) begin
      l1_tag_q[l1_victim]  <= fill_tag;
      l1_data_q[l1_victim] <= fill_data;
    end
  end

endmodule
