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
