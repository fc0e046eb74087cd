// Walk caches

module pst_pwc (
    clk,
    rst_n,
    s1_lk_valid,
    s1_lk_key,
    s1_rsp,
    s2_lk_valid,
    s2_lk_vmid,
    s2_lk_ipa,
    s2_rsp,
    s1_fill_valid,
    s1_fill,
    s1_fill_epoch,
    s2wc_fill_valid,
    s2wc_fill,
    s2wc_fill_epoch,
    ntlb_fill_valid,
    ntlb_fill,
    ntlb_fill_epoch,
    sdn_bc_valid,
    sdn_bc_desc,
    sdn_bc_epoch,
    sdn_bc_first,
    sdn_bc_last,
    sdn_bc_single,
    inv_ack,
    ras_valid,
    ras_event,
    ras_count
);

  parameter S1WC_ENTRIES = 64;
  parameter S2WC_ENTRIES = 64;
  parameter NTLB_ENTRIES = 64;

  `include "pst_defs.vh"
  // Coverage functions ignore the descriptor fields that their type does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "pst_inv_match.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam LEVELS = 4;

  input clk;
  input rst_n;

  // Lookups
  input s1_lk_valid;
  input [S1K_W-1:0] s1_lk_key;
  output [S1R_W_TOTAL-1:0] s1_rsp;
  input s2_lk_valid;
  input [VMID_W-1:0] s2_lk_vmid;
  input [PN_W-1:0] s2_lk_ipa;
  output [S2R_W_TOTAL-1:0] s2_rsp;

  // Fills
  input s1_fill_valid;
  input [S1F_W-1:0] s1_fill;
  input [EPOCH_W-1:0] s1_fill_epoch;
  input s2wc_fill_valid;
  input [S2F_W-1:0] s2wc_fill;
  input [EPOCH_W-1:0] s2wc_fill_epoch;
  input ntlb_fill_valid;
  input [NTF_W-1:0] ntlb_fill;
  input [EPOCH_W-1:0] ntlb_fill_epoch;

  // Shootdown
  input sdn_bc_valid;
  input [INVD_W-1:0] sdn_bc_desc;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  input sdn_bc_first;
  input sdn_bc_last;
  input sdn_bc_single;
  output inv_ack;

  // Error events
  output ras_valid;
  output [RASE_W-1:0] ras_event;
  output [RAS_NUM_W-1:0] ras_count;

  integer s1_idx;
  integer s1_lvl;
  integer s2_idx;
  integer s2_lvl;
  integer nt_idx;

  // Page inside the region of a table pointer read at a level. Lookups use
  // this copy so that the shared function is called from one process only.
  function automatic pwc_in_region;
    input [PN_W-1:0] page;
    input [PN_W-1:0] base;
    input [1:0] level;
    begin
      case (level)
        2'd0: pwc_in_region = (page[PN_W-1:27] == base[PN_W-1:27]);
        2'd1: pwc_in_region = (page[PN_W-1:18] == base[PN_W-1:18]);
        2'd2: pwc_in_region = (page[PN_W-1:9] == base[PN_W-1:9]);
        default: pwc_in_region = (page == base);
      endcase
    end
  endfunction

  // Track the epoch and the last batch
  reg [EPOCH_W-1:0] pwc_epoch;
  reg pwc_last_single;
  reg [INVD_W-1:0] pwc_last_desc;
  reg pwc_inv_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwc_epoch <= {EPOCH_W{1'b0}};
      pwc_last_single <= 1'b0;
      pwc_last_desc <= {INVD_W{1'b0}};
      pwc_inv_ack <= 1'b0;
    end else begin
      if (sdn_bc_valid && sdn_bc_first) begin
        pwc_epoch <= sdn_bc_epoch;
        pwc_last_single <= sdn_bc_single;
        pwc_last_desc <= sdn_bc_desc;
      end
      pwc_inv_ack <= sdn_bc_valid && sdn_bc_last;
    end
  end

  assign inv_ack = pwc_inv_ack;

  // A fill that meets the first descriptor of a batch is judged against that
  // batch, because the descriptor's clear lands on the same edge as the fill.
  wire pwc_bc_new = sdn_bc_valid && sdn_bc_first;
  wire [EPOCH_W-1:0] pwc_cur_epoch = pwc_bc_new ? sdn_bc_epoch : pwc_epoch;
  wire pwc_cur_single = pwc_bc_new ? sdn_bc_single : pwc_last_single;
  wire [INVD_W-1:0] pwc_cur_desc = pwc_bc_new ? sdn_bc_desc : pwc_last_desc;

  // Judge the S1WC fill
  wire pwc_s1_fill_cov = pst_inv_covers_s1wc(
      pwc_cur_desc,
      s1_fill[S1F_MODE_LSB+:MODE_W],
      s1_fill[S1F_VMID_LSB+:VMID_W],
      s1_fill[S1F_TAGID_LSB+:TAGID_W],
      s1_fill[S1F_DATA_LSB+S1R_IPA_LSB+:PN_W],
      s1_fill[S1F_DATA_LSB+S1R_SIG_LSB+:SIG_W],
      s1_fill[S1F_DATA_LSB+S1R_S2BLK_LSB]
  );
  wire pwc_s1_fill_ok = s1_fill_valid && pst_epoch_accept(
      s1_fill_epoch, pwc_cur_epoch, pwc_cur_single, pwc_s1_fill_cov
  );

  // Judge the S2WC fill
  wire pwc_s2wc_fill_cov = pst_inv_covers_s2wc(
      pwc_cur_desc,
      s2wc_fill[S2F_VMID_LSB+:VMID_W],
      s2wc_fill[S2F_IPA_LSB+:PN_W],
      s2wc_fill[S2F_LEVEL_LSB+:2]
  );
  wire pwc_s2wc_fill_ok = s2wc_fill_valid && pst_epoch_accept(
      s2wc_fill_epoch, pwc_cur_epoch, pwc_cur_single, pwc_s2wc_fill_cov
  );

  // Judge the NTLB fill
  wire pwc_ntlb_fill_cov = pst_inv_covers_ntlb(
      pwc_cur_desc,
      ntlb_fill[NTF_VMID_LSB+:VMID_W],
      ntlb_fill[NTF_IPA_LSB+:PN_W],
      ntlb_fill[NTF_SIZE_LSB+:SIZE_W]
  );
  wire pwc_ntlb_fill_ok = ntlb_fill_valid && pst_epoch_accept(
      ntlb_fill_epoch, pwc_cur_epoch, pwc_cur_single, pwc_ntlb_fill_cov
  );

  // Decode the broadcast descriptor once. Each entry then compares only the
  // fields that the descriptor type uses, which gives the coverage of
  // pst_inv_covers_s1wc, pst_inv_covers_s2wc and pst_inv_covers_ntlb.
  wire [INV_TYPE_W-1:0] pwc_bc_type = sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W];
  wire [VMID_W-1:0] pwc_bc_vmid = sdn_bc_desc[INVD_VMID_LSB+:VMID_W];
  wire [TAGID_W-1:0] pwc_bc_tagid = sdn_bc_desc[INVD_TAGID_LSB+:TAGID_W];
  wire [PN_W-1:0] pwc_bc_page = sdn_bc_desc[INVD_PAGE_LSB+:PN_W];
  wire [SIG_W-1:0] pwc_bc_sig = {{(SIG_W - 1) {1'b0}}, 1'b1} << pst_sig_index(pwc_bc_page);
  reg [(1<<MODE_W)-1:0] s1inv_modes;
  reg s1inv_vmid;
  reg s1inv_tagid;
  reg s1inv_ipa;
  wire s2inv_any = sdn_bc_valid && (pwc_bc_type == INV_S2_IPA || pwc_bc_type == INV_S2_VMID);
  wire s2inv_page = (pwc_bc_type == INV_S2_IPA);

  // Select the entry modes and fields of each type
  always @* begin
    s1inv_modes = {(1 << MODE_W) {1'b0}};
    s1inv_vmid  = 1'b0;
    s1inv_tagid = 1'b0;
    s1inv_ipa   = 1'b0;
    case (pwc_bc_type)
      INV_GUEST_VA, INV_GUEST_PCID: begin
        s1inv_modes[MODE_NESTED] = 1'b1;
        s1inv_modes[MODE_S2OFF] = 1'b1;
        s1inv_vmid = 1'b1;
        s1inv_tagid = 1'b1;
      end
      INV_GUEST_GLOBAL, INV_GUEST_ALL, INV_S2_VMID: begin
        s1inv_modes[MODE_NESTED] = 1'b1;
        s1inv_modes[MODE_S2OFF] = 1'b1;
        s1inv_vmid = 1'b1;
      end
      INV_HOST_VA, INV_HOST_ASID: begin
        s1inv_modes[MODE_HOST] = 1'b1;
        s1inv_tagid = 1'b1;
      end
      INV_S2_IPA: begin
        s1inv_modes[MODE_NESTED] = 1'b1;
        s1inv_vmid = 1'b1;
        s1inv_ipa = 1'b1;
      end
      default: s1inv_modes = {(1 << MODE_W) {1'b0}};
    endcase
    if (!sdn_bc_valid) s1inv_modes = {(1 << MODE_W) {1'b0}};
  end

  // The stored S1WC fill marks the hit field, so parity covers a full response.
  wire [S1F_W-1:0] pwc_s1_fill_entry = s1_fill | ({{(S1F_W - 1) {1'b0}}, 1'b1} << S1F_DATA_LSB);

  // A fill whose key a valid entry already holds is dropped, so walkers that
  // fill the same table pointer at once leave one entry. Entries cleared in
  // the same cycle do not count.

  // Each structure has one key compare per entry. A descriptor that clears
  // the structure takes it first, then a lookup, then the duplicate check of
  // a fill. A lookup that loses it answers a miss, and a fill that loses it
  // is written without the check. Both are correct, because a miss only
  // repeats a walk step and a duplicate only holds a second copy of an entry.
  wire s1wc_lk_take = s1_lk_valid && !sdn_bc_valid;
  wire s1wc_dup_take = !s1_lk_valid && !sdn_bc_valid;
  wire s2_lk_take = s2_lk_valid && !s2inv_any;
  wire s2_dup_take = !s2_lk_valid && !s2inv_any;

  // Compare and clear the S1WC. Key fields of the entries and of a response entry
  // are read only where needed, so the unused-bit waivers below are expected.
  wire [S1WC_ENTRIES*S1F_W-1:0] s1wc_entries;
  wire [S1WC_ENTRIES-1:0] s1wc_valids;
  wire [S1K_W-1:0] s1wc_lf_key = s1_lk_valid ? s1_lk_key : s1_fill[S1K_W-1:0];
  wire [VMID_W-1:0] s1wc_key_vmid = sdn_bc_valid ? pwc_bc_vmid : s1wc_lf_key[S1F_VMID_LSB+:VMID_W];
  wire [TAGID_W-1:0] s1wc_key_tagid =
      sdn_bc_valid ? pwc_bc_tagid : s1wc_lf_key[S1F_TAGID_LSB+:TAGID_W];
  wire [1:0] s1wc_fill_level = s1_fill[S1F_DATA_LSB+S1R_LEVEL_LSB+:2];
  reg [LEVELS*S1WC_ENTRIES-1:0] s1wc_hit;
  reg [S1WC_ENTRIES-1:0] s1wc_clear;
  reg [S1F_W-1:0] s1wc_e;
  reg s1wc_vmid_eq;
  reg s1wc_tagid_eq;
  reg s1wc_match;
  reg s1wc_dup;

  always @* begin
    s1wc_hit   = {(LEVELS * S1WC_ENTRIES) {1'b0}};
    s1wc_clear = {S1WC_ENTRIES{1'b0}};
    for (s1_idx = 0; s1_idx < S1WC_ENTRIES; s1_idx = s1_idx + 1) begin
      s1wc_e = s1wc_entries[s1_idx*S1F_W+:S1F_W];
      s1wc_vmid_eq = (s1wc_e[S1F_VMID_LSB+:VMID_W] == s1wc_key_vmid);
      s1wc_tagid_eq = (s1wc_e[S1F_TAGID_LSB+:TAGID_W] == s1wc_key_tagid);
      s1wc_match = s1wc_valids[s1_idx] && s1wc_vmid_eq && s1wc_tagid_eq &&
          (s1wc_e[S1F_MODE_LSB+:MODE_W] == s1wc_lf_key[S1F_MODE_LSB+:MODE_W]) &&
          (s1wc_e[S1F_ROOT_LSB+:PN_W] == s1wc_lf_key[S1F_ROOT_LSB+:PN_W]) &&
          pwc_in_region(
        s1wc_lf_key[S1F_VPN_LSB+:PN_W],
        s1wc_e[S1F_VPN_LSB+:PN_W],
        s1wc_e[S1F_DATA_LSB+S1R_LEVEL_LSB+:2]
      );
      for (s1_lvl = 0; s1_lvl < LEVELS; s1_lvl = s1_lvl + 1) begin
        s1wc_hit[s1_lvl*S1WC_ENTRIES+s1_idx] = s1wc_match && (s1wc_e[S1F_DATA_LSB+S1R_LEVEL_LSB+:2] == s1_lvl[1:0]);
      end
      s1wc_clear[s1_idx] = s1inv_modes[s1wc_e[S1F_MODE_LSB+:MODE_W]] &&
          (!s1inv_vmid || s1wc_vmid_eq) && (!s1inv_tagid || s1wc_tagid_eq) &&
          (!s1inv_ipa || s1wc_e[S1F_DATA_LSB+S1R_S2BLK_LSB] ||
           |(s1wc_e[S1F_DATA_LSB+S1R_SIG_LSB+:SIG_W] & pwc_bc_sig) ||
           s1wc_e[S1F_DATA_LSB+S1R_IPA_LSB+:PN_W] == pwc_bc_page);
    end

    // Find the fill's key at its level
    s1wc_dup = s1wc_dup_take &&
        |(s1wc_hit[s1wc_fill_level*S1WC_ENTRIES+:S1WC_ENTRIES] & ~s1wc_clear);
  end

  wire s1wc_rsp_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S1F_W-1:0] s1wc_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire s1wc_perr;

  pst_pwc_store #(
      .ENTRIES(S1WC_ENTRIES),
      .ENTRY_W(S1F_W),
      .LEVELS (LEVELS)
  ) u_s1wc (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(s1wc_lk_take),
      .lk_hit(s1wc_hit),
      .inv_clear(s1wc_clear),
      .fill_valid(pwc_s1_fill_ok && !s1wc_dup),
      .fill_entry(pwc_s1_fill_entry),
      .entries(s1wc_entries),
      .valids(s1wc_valids),
      .rsp_hit(s1wc_rsp_hit),
      .rsp_entry(s1wc_rsp_entry),
      .perr_valid(s1wc_perr)
  );

  assign s1_rsp = {s1wc_rsp_entry[S1F_DATA_LSB+S1R_W_TOTAL-1:S1F_DATA_LSB+1], s1wc_rsp_hit};

  // Compare and clear the S2WC
  wire [S2WC_ENTRIES*S2F_W-1:0] s2wc_entries;
  wire [S2WC_ENTRIES-1:0] s2wc_valids;
  wire [VMID_W-1:0] s2wc_key_vmid = s2inv_any ? pwc_bc_vmid :
      s2_lk_valid ? s2_lk_vmid : s2wc_fill[S2F_VMID_LSB+:VMID_W];
  wire [PN_W-1:0] s2wc_key_ipa = s2inv_any ? pwc_bc_page :
      s2_lk_valid ? s2_lk_ipa : s2wc_fill[S2F_IPA_LSB+:PN_W];
  wire [1:0] s2wc_fill_level = s2wc_fill[S2F_LEVEL_LSB+:2];
  reg [LEVELS*S2WC_ENTRIES-1:0] s2wc_hit;
  reg [S2WC_ENTRIES-1:0] s2wc_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [S2F_W-1:0] s2wc_e;
  /* verilator lint_on UNUSEDSIGNAL */
  reg s2wc_vmid_eq;
  reg s2wc_region;
  reg s2wc_dup;

  always @* begin
    s2wc_hit   = {(LEVELS * S2WC_ENTRIES) {1'b0}};
    s2wc_clear = {S2WC_ENTRIES{1'b0}};
    for (s2_idx = 0; s2_idx < S2WC_ENTRIES; s2_idx = s2_idx + 1) begin
      s2wc_e = s2wc_entries[s2_idx*S2F_W+:S2F_W];
      s2wc_vmid_eq = (s2wc_e[S2F_VMID_LSB+:VMID_W] == s2wc_key_vmid);
      s2wc_region =
          pwc_in_region(s2wc_key_ipa, s2wc_e[S2F_IPA_LSB+:PN_W], s2wc_e[S2F_LEVEL_LSB+:2]);
      for (s2_lvl = 0; s2_lvl < LEVELS; s2_lvl = s2_lvl + 1) begin
        s2wc_hit[s2_lvl*S2WC_ENTRIES+s2_idx] = s2wc_valids[s2_idx] && s2wc_vmid_eq &&
            s2wc_region && (s2wc_e[S2F_LEVEL_LSB+:2] == s2_lvl[1:0]);
      end
      s2wc_clear[s2_idx] = s2inv_any && s2wc_vmid_eq && (!s2inv_page || s2wc_region);
    end

    // Find the fill's key at its level
    s2wc_dup = s2_dup_take && |(s2wc_hit[s2wc_fill_level*S2WC_ENTRIES+:S2WC_ENTRIES] & ~s2wc_clear);
  end

  wire s2wc_rsp_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S2F_W-1:0] s2wc_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire s2wc_perr;

  pst_pwc_store #(
      .ENTRIES(S2WC_ENTRIES),
      .ENTRY_W(S2F_W),
      .LEVELS (LEVELS)
  ) u_s2wc (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(s2_lk_take),
      .lk_hit(s2wc_hit),
      .inv_clear(s2wc_clear),
      .fill_valid(pwc_s2wc_fill_ok && !s2wc_dup),
      .fill_entry(s2wc_fill),
      .entries(s2wc_entries),
      .valids(s2wc_valids),
      .rsp_hit(s2wc_rsp_hit),
      .rsp_entry(s2wc_rsp_entry),
      .perr_valid(s2wc_perr)
  );

  // Compare and clear the NTLB
  wire [NTLB_ENTRIES*NTF_W-1:0] ntlb_entries;
  wire [NTLB_ENTRIES-1:0] ntlb_valids;
  wire [VMID_W-1:0] ntlb_key_vmid = s2inv_any ? pwc_bc_vmid :
      s2_lk_valid ? s2_lk_vmid : ntlb_fill[NTF_VMID_LSB+:VMID_W];
  wire [PN_W-1:0] ntlb_key_ipa = s2inv_any ? pwc_bc_page :
      s2_lk_valid ? s2_lk_ipa : ntlb_fill[NTF_IPA_LSB+:PN_W];
  reg [NTLB_ENTRIES-1:0] ntlb_hit;
  reg [NTLB_ENTRIES-1:0] ntlb_clear;
  reg [NTLB_ENTRIES-1:0] ntlb_same_size;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NTF_W-1:0] ntlb_e;
  /* verilator lint_on UNUSEDSIGNAL */
  reg ntlb_vmid_eq;
  reg ntlb_in_page;
  reg ntlb_dup;

  always @* begin
    ntlb_hit = {NTLB_ENTRIES{1'b0}};
    ntlb_clear = {NTLB_ENTRIES{1'b0}};
    ntlb_same_size = {NTLB_ENTRIES{1'b0}};
    for (nt_idx = 0; nt_idx < NTLB_ENTRIES; nt_idx = nt_idx + 1) begin
      ntlb_e = ntlb_entries[nt_idx*NTF_W+:NTF_W];
      ntlb_vmid_eq = (ntlb_e[NTF_VMID_LSB+:VMID_W] == ntlb_key_vmid);
      ntlb_in_page =
          pst_page_in(ntlb_key_ipa, ntlb_e[NTF_IPA_LSB+:PN_W], ntlb_e[NTF_SIZE_LSB+:SIZE_W]);
      ntlb_hit[nt_idx] = ntlb_valids[nt_idx] && ntlb_vmid_eq && ntlb_in_page;
      ntlb_clear[nt_idx] = s2inv_any && ntlb_vmid_eq && (!s2inv_page || ntlb_in_page);
      ntlb_same_size[nt_idx] = (ntlb_e[NTF_SIZE_LSB+:SIZE_W] == ntlb_fill[NTF_SIZE_LSB+:SIZE_W]);
    end

    // Find the fill's key at its size
    ntlb_dup = s2_dup_take && |(ntlb_hit & ntlb_same_size & ~ntlb_clear);
  end

  wire ntlb_rsp_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NTF_W-1:0] ntlb_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ntlb_perr;

  pst_pwc_store #(
      .ENTRIES(NTLB_ENTRIES),
      .ENTRY_W(NTF_W),
      .LEVELS (1)
  ) u_ntlb (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(s2_lk_take),
      .lk_hit(ntlb_hit),
      .inv_clear(ntlb_clear),
      .fill_valid(pwc_ntlb_fill_ok && !ntlb_dup),
      .fill_entry(ntlb_fill),
      .entries(ntlb_entries),
      .valids(ntlb_valids),
      .rsp_hit(ntlb_rsp_hit),
      .rsp_entry(ntlb_rsp_entry),
      .perr_valid(ntlb_perr)
  );

  // Assemble the stage-2 response
  assign s2_rsp = {
    s2wc_rsp_entry[S2F_PA_LSB+:PN_W],
    s2wc_rsp_entry[S2F_LEVEL_LSB+:2],
    s2wc_rsp_hit,
    ntlb_rsp_entry[NTF_MT_LSB+:MT_W],
    ntlb_rsp_entry[NTF_PERM_LSB+:3],
    ntlb_rsp_entry[NTF_SIZE_LSB+:SIZE_W],
    ntlb_rsp_entry[NTF_PPN_LSB+:PN_W],
    ntlb_rsp_hit
  };

  // Keep lookup pages for the error log
  reg [PN_W-1:0] pwc_s1_page_s1;
  reg [PN_W-1:0] pwc_s2_page_s1;

  always @(posedge clk) begin
    if (s1_lk_valid) pwc_s1_page_s1 <= s1_lk_key[S1F_VPN_LSB+:PN_W];
    if (s2_lk_valid) pwc_s2_page_s1 <= s2_lk_ipa;
  end

  // Report every parity error of a cycle in the next cycle. Each structure
  // checks one entry per lookup, so a cycle finds at most three errors and no
  // queue is needed. The event carries the page of the first structure in
  // the order S1WC, S2WC, NTLB.
  reg pwc_ras_valid;
  reg [1:0] pwc_ras_num;
  reg pwc_ras_from_s1;
  reg [PN_W-1:0] pwc_s1_page_s2;
  reg [PN_W-1:0] pwc_s2_page_s2;
  reg [PN_W-1:0] pwc_s1_page_s3;
  reg [PN_W-1:0] pwc_s2_page_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwc_ras_valid <= 1'b0;
      pwc_ras_num <= 2'd0;
      pwc_ras_from_s1 <= 1'b0;
    end else begin
      pwc_ras_valid <= s1wc_perr || s2wc_perr || ntlb_perr;
      pwc_ras_num <= {1'b0, s1wc_perr} + {1'b0, s2wc_perr} + {1'b0, ntlb_perr};
      pwc_ras_from_s1 <= s1wc_perr;
    end
  end

  // Select the page after the flops, because the parity result arrives too
  // late in the cycle to enable the page register.
  always @(posedge clk) begin
    pwc_s1_page_s2 <= pwc_s1_page_s1;
    pwc_s2_page_s2 <= pwc_s2_page_s1;
    pwc_s1_page_s3 <= pwc_s1_page_s2;
    pwc_s2_page_s3 <= pwc_s2_page_s2;
  end

  wire [PN_W-1:0] pwc_ras_page = pwc_ras_from_s1 ? pwc_s1_page_s3 : pwc_s2_page_s3;

  assign ras_valid = pwc_ras_valid;
  assign ras_event = {pwc_ras_page, {PAGE_SHIFT{1'b0}}, {CORE_W{1'b0}}, RAS_PWC_PARITY};
  assign ras_count = {{(RAS_NUM_W - 2) {1'b0}}, pwc_ras_num};

endmodule
