// Walk-cache entry store

module pst_pwc_store (
    clk,
    rst_n,
    lk_valid,
    lk_hit,
    inv_clear,
    fill_valid,
    fill_entry,
    entries,
    valids,
    rsp_hit,
    rsp_entry,
    perr_valid
);

  parameter ENTRIES = 64;
  parameter ENTRY_W = 64;
  parameter LEVELS = 4;

  `include "pst_defs.vh"

  localparam INDEX_W = $clog2(ENTRIES);

  input clk;
  input rst_n;
  input lk_valid;
  input [LEVELS*ENTRIES-1:0] lk_hit;
  input [ENTRIES-1:0] inv_clear;
  input fill_valid;
  input [ENTRY_W-1:0] fill_entry;
  output [ENTRIES*ENTRY_W-1:0] entries;
  output [ENTRIES-1:0] valids;
  output rsp_hit;
  output [ENTRY_W-1:0] rsp_entry;
  output perr_valid;

  // Entry arrays
  reg [ENTRY_W-1:0] pwc_entry[0:ENTRIES-1];
  reg [ENTRIES-1:0] pwc_valid;
  reg [ENTRIES-1:0] pwc_filled;
  reg [ENTRIES-1:0] pwc_parity;
  reg [ENTRIES-1:0] pwc_used;
  reg [ENTRIES-1:0] pwc_touched;

  // Lookup pipeline
  reg pwc_lk_valid_s1;
  reg [LEVELS*ENTRIES-1:0] pwc_hit_s1;
  reg [ENTRIES-1:0] pwc_written_s1;
  reg [ENTRIES-1:0] pwc_cleared_s1;
  reg pwc_selected_s2;
  reg [ENTRIES-1:0] pwc_sel_s2;
  reg [ENTRY_W-1:0] pwc_copy_entry_s2;
  reg pwc_copy_valid_s2;
  reg pwc_copy_parity_s2;
  reg pwc_copy_filled_s2;
  reg pwc_rsp_hit_s3;
  reg [ENTRY_W-1:0] pwc_rsp_entry_s3;

  integer lvl_idx;
  integer span_idx;
  integer read_idx;
  integer victim_idx;
  integer vec_idx;
  integer data_idx;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_flat
      assign entries[g*ENTRY_W+:ENTRY_W] = pwc_entry[g];
    end
  endgenerate
  assign valids = pwc_valid;

  // Register the compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwc_lk_valid_s1 <= 1'b0;
      pwc_hit_s1 <= {(LEVELS * ENTRIES) {1'b0}};
    end else begin
      pwc_lk_valid_s1 <= lk_valid;
      pwc_hit_s1 <= lk_valid ? lk_hit : {(LEVELS * ENTRIES) {1'b0}};
    end
  end

  // Entries rewritten or cleared since the compare answer a miss, because
  // their data no longer belongs to the compared tag or was already reported.
  wire [ENTRIES-1:0] pwc_stale_s1 = pwc_written_s1 | pwc_cleared_s1;

  // Pick the deepest level that hit
  reg [ENTRIES-1:0] pwc_level_vec_s1;
  reg pwc_any_s1;

  always @* begin
    pwc_level_vec_s1 = {ENTRIES{1'b0}};
    pwc_any_s1 = 1'b0;
    for (lvl_idx = 0; lvl_idx < LEVELS; lvl_idx = lvl_idx + 1) begin
      if (|(pwc_hit_s1[lvl_idx*ENTRIES+:ENTRIES] & ~pwc_stale_s1)) begin
        pwc_level_vec_s1 = pwc_hit_s1[lvl_idx*ENTRIES+:ENTRIES] & ~pwc_stale_s1;
        pwc_any_s1 = 1'b1;
      end
    end
  end

  // Select the lowest hit entry of that level. The prefix OR is built in
  // log2(ENTRIES) steps to keep the select off a 64-deep priority chain.
  reg [ENTRIES-1:0] pwc_below_s1;
  reg [ENTRIES-1:0] pwc_onehot_s1;

  always @* begin
    pwc_below_s1 = pwc_level_vec_s1 << 1;
    for (span_idx = 1; span_idx < ENTRIES; span_idx = span_idx * 2) begin
      pwc_below_s1 = pwc_below_s1 | (pwc_below_s1 << span_idx);
    end
    pwc_onehot_s1 = pwc_level_vec_s1 & ~pwc_below_s1;
  end

  // Read the selected entry
  reg [ENTRY_W-1:0] pwc_read_entry_s1;

  always @* begin
    pwc_read_entry_s1 = {ENTRY_W{1'b0}};
    for (read_idx = 0; read_idx < ENTRIES; read_idx = read_idx + 1) begin
      pwc_read_entry_s1 = pwc_read_entry_s1 | (pwc_entry[read_idx] & {ENTRY_W{pwc_onehot_s1[read_idx]}});
    end
  end

  wire pwc_select_s1 = pwc_lk_valid_s1 && pwc_any_s1;

  // Register the selection and a copy of the entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwc_selected_s2 <= 1'b0;
      pwc_sel_s2 <= {ENTRIES{1'b0}};
    end else begin
      pwc_selected_s2 <= pwc_select_s1;
      pwc_sel_s2 <= pwc_select_s1 ? pwc_onehot_s1 : {ENTRIES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (pwc_lk_valid_s1) begin
      pwc_copy_entry_s2  <= pwc_read_entry_s1;
      pwc_copy_valid_s2  <= |(pwc_valid & pwc_onehot_s1);
      pwc_copy_parity_s2 <= |(pwc_parity & pwc_onehot_s1);
      pwc_copy_filled_s2 <= |(pwc_filled & pwc_onehot_s1);
    end
  end

  // An entry written or cleared at the end of the select cycle answers a
  // miss without a check. The copy no longer matches it, or its error was
  // already reported.
  wire pwc_gone_s2 = |(pwc_sel_s2 & pwc_stale_s1);
  wire pwc_check_s2 = pwc_selected_s2 && !pwc_gone_s2;

  // Check parity of the copy. An entry not filled since reset has unknown
  // parity, so it fails the check, and a valid bit that flips on there is
  // caught as a parity error.
  wire pwc_copy_ok_s2 = pwc_copy_filled_s2 &&
      (^{pwc_copy_valid_s2, pwc_copy_entry_s2}) == pwc_copy_parity_s2;
  wire pwc_hit_ok_s2 = pwc_check_s2 && pwc_copy_ok_s2;
  wire pwc_perr_s2 = pwc_check_s2 && !pwc_copy_ok_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwc_rsp_hit_s3 <= 1'b0;
    end else begin
      pwc_rsp_hit_s3 <= pwc_hit_ok_s2;
    end
  end

  always @(posedge clk) begin
    if (pwc_hit_ok_s2) pwc_rsp_entry_s3 <= pwc_copy_entry_s2;
  end

  assign rsp_hit = pwc_rsp_hit_s3;
  assign rsp_entry = pwc_rsp_entry_s3;
  assign perr_valid = pwc_perr_s2;

  // Fold in the touches of the last cycle. The touches are registered
  // because the fill enable arrives late, after the duplicate check.
  reg [ENTRIES-1:0] pwc_used_now;

  always @* begin
    pwc_used_now = pwc_used | pwc_touched;
    if (&pwc_used_now) pwc_used_now = pwc_touched;
  end

  // Choose a victim, invalid entries first, then not recently used
  reg [INDEX_W-1:0] pwc_victim;

  always @* begin
    pwc_victim = {INDEX_W{1'b0}};
    for (victim_idx = ENTRIES - 1; victim_idx >= 0; victim_idx = victim_idx - 1) begin
      if (!pwc_used_now[victim_idx]) pwc_victim = victim_idx[INDEX_W-1:0];
    end
    for (victim_idx = ENTRIES - 1; victim_idx >= 0; victim_idx = victim_idx - 1) begin
      if (!pwc_valid[victim_idx]) pwc_victim = victim_idx[INDEX_W-1:0];
    end
  end

  // Collect fills, clears and touches. A selected entry is touched in the
  // select cycle, before its parity is known. An entry that fails is cleared
  // one cycle later, and a cleared entry is replaced first whatever its bit.
  reg [ENTRIES-1:0] pwc_fill_vec;
  reg [ENTRIES-1:0] pwc_clear_vec;
  reg [ENTRIES-1:0] pwc_touch_vec;

  always @* begin
    pwc_fill_vec  = {ENTRIES{1'b0}};
    pwc_clear_vec = {ENTRIES{1'b0}};
    pwc_touch_vec = {ENTRIES{1'b0}};
    for (vec_idx = 0; vec_idx < ENTRIES; vec_idx = vec_idx + 1) begin
      pwc_fill_vec[vec_idx] = fill_valid && (pwc_victim == vec_idx[INDEX_W-1:0]);
      pwc_clear_vec[vec_idx] = pwc_valid[vec_idx] && !pwc_fill_vec[vec_idx] &&
          (inv_clear[vec_idx] || (pwc_perr_s2 && pwc_sel_s2[vec_idx]));
      pwc_touch_vec[vec_idx] = pwc_fill_vec[vec_idx] || (pwc_select_s1 && pwc_onehot_s1[vec_idx]);
    end
  end

  // Update valid and replacement state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwc_valid <= {ENTRIES{1'b0}};
      pwc_filled <= {ENTRIES{1'b0}};
      pwc_used <= {ENTRIES{1'b0}};
      pwc_touched <= {ENTRIES{1'b0}};
      pwc_written_s1 <= {ENTRIES{1'b0}};
      pwc_cleared_s1 <= {ENTRIES{1'b0}};
    end else begin
      pwc_valid <= (pwc_valid & ~pwc_clear_vec) | pwc_fill_vec;
      pwc_filled <= pwc_filled | pwc_fill_vec;
      pwc_used <= pwc_used_now;
      pwc_touched <= pwc_touch_vec;
      pwc_written_s1 <= pwc_fill_vec;
      pwc_cleared_s1 <= pwc_clear_vec;
    end
  end

  // Write entry data and parity. A clear flips the parity bit, so a valid bit
  // that later flips back on is caught as a parity error.
  always @(posedge clk) begin
    for (data_idx = 0; data_idx < ENTRIES; data_idx = data_idx + 1) begin
      if (pwc_fill_vec[data_idx]) begin
        pwc_entry[data_idx]  <= fill_entry;
        pwc_parity[data_idx] <= ^{1'b1, fill_entry};
      end else if (pwc_clear_vec[data_idx]) begin
        pwc_parity[data_idx] <= !pwc_parity[data_idx];
      end
    end
  end

endmodule
