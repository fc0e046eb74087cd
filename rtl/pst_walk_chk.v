// Walk descriptor check

module pst_walk_chk (
    desc,
    level,
    host,
    stage2,
    chk_np,
    chk_rsvd,
    chk_table,
    chk_leaf,
    chk_page,
    chk_size,
    chk_r,
    chk_w,
    chk_x,
    chk_u,
    chk_g,
    chk_mt,
    chk_a,
    chk_d
);

  `include "pst_defs.vh"

  input [DESC_W-1:0] desc;
  input [1:0] level;
  input host;
  input stage2;
  output reg chk_np;
  output reg chk_rsvd;
  output reg chk_table;
  output reg chk_leaf;
  output reg [PN_W-1:0] chk_page;
  output reg [SIZE_W-1:0] chk_size;
  output reg chk_r;
  output reg chk_w;
  output reg chk_x;
  output reg chk_u;
  output reg chk_g;
  output reg [MT_W-1:0] chk_mt;
  output reg chk_a;
  output reg chk_d;

  // Level decode
  wire chk_lvl0 = (level == 2'd0);
  wire chk_lvl1 = (level == 2'd1);
  wire chk_lvl2 = (level == 2'd2);
  wire chk_lvl3 = (level == 2'd3);

  // Guest format
  wire chk_g_ps = desc[GD_PS] && !chk_lvl3;
  wire chk_g_leaf = chk_lvl3 || (chk_g_ps && (chk_lvl1 || chk_lvl2));
  wire chk_g_rsvd = (|desc[GD_RSVD_MSB:GD_RSVD_LSB]) || (chk_lvl0 && desc[GD_PS]) ||
      (chk_g_ps && chk_lvl1 && (|desc[29:13])) || (chk_g_ps && chk_lvl2 && (|desc[20:13]));
  wire [MT_W-1:0] chk_g_mt = desc[GD_PCD] ? MT_UC : (desc[GD_PWT] ? MT_WT : MT_WB);

  // Host format
  wire chk_h_tbit = desc[HD_TABLE];
  wire chk_h_leaf = (chk_lvl3 && chk_h_tbit) || (!chk_h_tbit && (chk_lvl1 || chk_lvl2));
  wire [MT_W-1:0] chk_h_mt = desc[HD_MT_MSB:HD_MT_LSB];
  wire chk_h_rsvd = (|desc[HD_RSVD_MSB:HD_RSVD_LSB]) || desc[HD_RSVD11] ||
      (!chk_h_tbit && (chk_lvl0 || chk_lvl3)) || (!chk_h_tbit && chk_lvl1 && (|desc[29:12])) ||
      (!chk_h_tbit && chk_lvl2 && (|desc[20:12])) || (chk_h_leaf && (chk_h_mt > MT_WB));

  // Leaf size by level
  reg [SIZE_W-1:0] chk_lvl_size;

  always @* begin
    case (level)
      2'd1: chk_lvl_size = SIZE_1G;
      2'd2: chk_lvl_size = SIZE_2M;
      default: chk_lvl_size = SIZE_4K;
    endcase
  end

  // Select the format
  always @* begin
    chk_np = 1'b0;
    chk_rsvd = 1'b0;
    chk_table = 1'b0;
    chk_leaf = 1'b0;
    chk_page = desc[GD_ADDR_MSB:GD_ADDR_LSB];
    chk_size = chk_lvl_size;
    chk_r = 1'b1;
    chk_w = 1'b1;
    chk_x = 1'b1;
    chk_u = 1'b1;
    chk_g = 1'b0;
    chk_mt = MT_WB;
    chk_a = 1'b1;
    chk_d = 1'b1;
    if (host) begin
      chk_np = !desc[HD_VALID];
      chk_rsvd = desc[HD_VALID] && chk_h_rsvd;
      chk_table = desc[HD_VALID] && !chk_h_rsvd && !chk_h_leaf;
      chk_leaf = desc[HD_VALID] && !chk_h_rsvd && chk_h_leaf;
      if (chk_h_leaf) begin
        chk_r  = desc[HD_R];
        chk_w  = desc[HD_W];
        chk_x  = desc[HD_X];
        chk_u  = stage2 || desc[HD_U];
        chk_g  = !stage2 && desc[HD_G];
        chk_mt = chk_h_mt;
        chk_a  = desc[HD_AF];
      end
    end else begin
      chk_np = !desc[GD_P];
      chk_rsvd = desc[GD_P] && chk_g_rsvd;
      chk_table = desc[GD_P] && !chk_g_rsvd && !chk_g_leaf;
      chk_leaf = desc[GD_P] && !chk_g_rsvd && chk_g_leaf;
      chk_w = desc[GD_RW];
      chk_u = desc[GD_US];
      chk_x = !desc[GD_NX];
      chk_a = desc[GD_A];
      if (chk_g_leaf) begin
        chk_g  = desc[GD_G];
        chk_mt = chk_g_mt;
        chk_d  = desc[GD_D];
      end
    end

    // Align a leaf page to its size
    if (chk_g_leaf && !host || chk_h_leaf && host) begin
      if (chk_lvl1) chk_page[17:0] = 18'd0;
      if (chk_lvl2) chk_page[8:0] = 9'd0;
    end
  end

endmodule
