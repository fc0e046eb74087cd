// L2 way compare and checks

module pst_l2_check (
    entry,
    req_mode,
    req_vmid,
    req_tagid,
    req_root,
    req_vpn,
    req_acc,
    req_user,
    probe_desc,
    filter_desc,
    parity_err,
    tag_hit,
    perm_ok,
    probe_cover,
    filter_cover
);

  parameter WAY_SIZE = 0;
  parameter NUM_FILTERS = 4;

  `include "pst_defs.vh"
  // The shared coverage functions leave some descriptor fields unused
  /* verilator lint_off UNUSEDSIGNAL */
  `include "pst_inv_match.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry word fields
  localparam ENT_MODE_LSB = 0;
  localparam ENT_VMID_LSB = ENT_MODE_LSB + MODE_W;
  localparam ENT_TAGID_LSB = ENT_VMID_LSB + VMID_W;
  localparam ENT_ROOT_LSB = ENT_TAGID_LSB + TAGID_W;
  localparam ENT_GLOBAL_LSB = ENT_ROOT_LSB + PN_W;
  localparam ENT_VPN_LSB = ENT_GLOBAL_LSB + 1;
  localparam ENT_PPN_LSB = ENT_VPN_LSB + PN_W;
  localparam ENT_PERM_LSB = ENT_PPN_LSB + PN_W;
  localparam ENT_MT_LSB = ENT_PERM_LSB + PERM_W;
  localparam ENT_DIRTY_LSB = ENT_MT_LSB + MT_W;
  localparam ENT_GSIZE_LSB = ENT_DIRTY_LSB + 1;
  localparam ENT_PAR_LSB = ENT_GSIZE_LSB + SIZE_W;
  localparam ENT_W = ENT_PAR_LSB + 1;

  // Page number bits below the entry's size
  localparam LOW_BITS = (WAY_SIZE == 2) ? 18 : (WAY_SIZE == 1) ? 9 : 0;
  localparam [SIZE_W-1:0] WAY_SIZE_CODE = WAY_SIZE;

  input [ENT_W-1:0] entry;
  input [MODE_W-1:0] req_mode;
  input [VMID_W-1:0] req_vmid;
  input [TAGID_W-1:0] req_tagid;
  input [PN_W-1:0] req_root;
  // Large ways ignore the page number bits inside their page
  /* verilator lint_off UNUSEDSIGNAL */
  input [PN_W-1:0] req_vpn;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ACC_W-1:0] req_acc;
  input req_user;
  input [INVD_W-1:0] probe_desc;
  input [NUM_FILTERS*INVD_W-1:0] filter_desc;
  output parity_err;
  output tag_hit;
  output perm_ok;
  output probe_cover;
  output [NUM_FILTERS-1:0] filter_cover;

  wire [MODE_W-1:0] ent_mode = entry[ENT_MODE_LSB+:MODE_W];
  wire [VMID_W-1:0] ent_vmid = entry[ENT_VMID_LSB+:VMID_W];
  wire [TAGID_W-1:0] ent_tagid = entry[ENT_TAGID_LSB+:TAGID_W];
  wire [PN_W-1:0] ent_root = entry[ENT_ROOT_LSB+:PN_W];
  wire ent_global = entry[ENT_GLOBAL_LSB];
  wire [PN_W-1:0] ent_vpn = entry[ENT_VPN_LSB+:PN_W];

  // Compare the page number at the way's size
  wire vpn_eq = (ent_vpn[PN_W-1:LOW_BITS] == req_vpn[PN_W-1:LOW_BITS]);

  // Global entries ignore the tag ID and the root
  wire ctx_eq = (ent_mode == req_mode) && (ent_vmid == req_vmid) &&
      (ent_global || ((ent_tagid == req_tagid) && (ent_root == req_root)));

  // Check coverage by the probe and by every filter slot
  reg [NUM_FILTERS-1:0] filter_hit;
  integer f;

  always @* begin
    for (f = 0; f < NUM_FILTERS; f = f + 1) begin
      filter_hit[f] = pst_inv_covers_tlb(
        filter_desc[f*INVD_W+:INVD_W],
        ent_mode,
        ent_vmid,
        ent_tagid,
        ent_global,
        ent_vpn,
        WAY_SIZE_CODE
      );
    end
  end

  // Check the access against the entry
  wire [PERM_W-1:0] ent_perm = entry[ENT_PERM_LSB+:PERM_W];
  wire ent_dirty = entry[ENT_DIRTY_LSB];
  wire acc_ok;

  // Declare the shared check in a scope of its own, because the output port
  // has the name of its function
  if (1) begin : g_access
    `include "pst_access.vh"
    assign acc_ok = perm_ok(req_acc, req_user, ent_perm, ent_dirty);
  end

  // Results are qualified by the valid pair in the stage after
  assign parity_err = ^entry;
  assign tag_hit = ctx_eq && vpn_eq;
  assign perm_ok = acc_ok;
  assign probe_cover = pst_inv_covers_tlb(
      probe_desc, ent_mode, ent_vmid, ent_tagid, ent_global, ent_vpn, WAY_SIZE_CODE
  );
  assign filter_cover = filter_hit;

endmodule
