// Bound assertions for al_pcl_trie

// disable iff samples the reset on the clock, which the design resets asynchronously
/* verilator lint_off SYNCASYNCNET */
// Whole buses come in and only some fields are checked
/* verilator lint_off UNUSEDSIGNAL */
module al_pcl_trie_chk #(
    parameter NODES = 256
) (
    clk,
    rst_n,
    iss_kind,
    iss_addr,
    iss_loc,
    tri_busy,
    level_cs,
    level_we,
    level0_addr,
    level_addr
);

  `include "al_pcl_defs.vh"

  localparam LEVELS = PCL_TRIE_LEVELS;
  localparam LEVEL0_W = $clog2(PCL_TRIE_L0_ENTRIES);
  localparam NODE_ADDR_W = $clog2(NODES * 16);

  // Level L meets every slot 1 + 3 L cycles after issue
  localparam FIRST_STAGE = 1;
  localparam LEVEL_STAGES = 3;
  localparam DEPTH = FIRST_STAGE + LEVEL_STAGES * (LEVELS - 1) + 1;

  input logic clk;
  input logic rst_n;
  input logic [PCL_KIND_W-1:0] iss_kind;
  input logic [PCL_ADDR_W-1:0] iss_addr;
  input logic [PCL_LOC_W-1:0] iss_loc;
  input logic tri_busy;
  input logic [LEVELS-1:0] level_cs;
  input logic [LEVELS-1:0] level_we;
  input logic [LEVEL0_W-1:0] level0_addr;
  input logic [(LEVELS-1)*NODE_ADDR_W-1:0] level_addr;

  logic own_slot;

  assign own_slot = iss_kind == PCL_KIND_KEY || iss_kind == PCL_KIND_TREAD ||
      iss_kind == PCL_KIND_TWRITE;

  // Issue bus history, entry s holds the slot issued s cycles ago
  logic [PCL_KIND_W-1:0] kind_h[DEPTH];
  logic [PCL_TRIE_LEVEL_W-1:0] level_h[DEPTH];
  logic [PCL_TRIE_INDEX_W-1:0] index_h[DEPTH];
  logic [LEVEL0_W-1:0] top_h[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s < DEPTH; s++) kind_h[s] <= PCL_KIND_NONE;
    end else begin
      for (int s = 1; s < DEPTH; s++) kind_h[s] <= s == 1 ? iss_kind : kind_h[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 1; s < DEPTH; s++) begin
      level_h[s] <= s == 1 ? iss_loc[PCL_LOC_LEVEL_LSB+:PCL_TRIE_LEVEL_W] : level_h[s-1];
      index_h[s] <= s == 1 ? iss_loc[PCL_LOC_INDEX_LSB+:PCL_TRIE_INDEX_W] : index_h[s-1];
      top_h[s]   <= s == 1 ? iss_addr[PCL_ADDR_W-1-:LEVEL0_W] : top_h[s-1];
    end
  end

  assign kind_h[0]  = iss_kind;
  assign level_h[0] = iss_loc[PCL_LOC_LEVEL_LSB+:PCL_TRIE_LEVEL_W];
  assign index_h[0] = iss_loc[PCL_LOC_INDEX_LSB+:PCL_TRIE_INDEX_W];
  assign top_h[0]   = iss_addr[PCL_ADDR_W-1-:LEVEL0_W];

  // Checks start when rst_n rises after a falling edge. Before that the
  // flops behind an asynchronous reset hold their power-up state, which no
  // property describes. A run that never gives that edge is reported.
  /* verilator lint_off PROCASSINIT */
  logic fallen_q = 1'b0;
  logic armed_q = 1'b0;
  int   unarmed_edges = 0;
  /* verilator lint_on PROCASSINIT */
  logic armed;

  always @(negedge rst_n) begin
    fallen_q <= 1'b1;
  end

  always @(posedge rst_n) begin
    if (fallen_q) armed_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !armed_q && unarmed_edges < 64) begin
      unarmed_edges <= unarmed_edges + 1;
      if (unarmed_edges == 63) $error("no falling edge of rst_n seen, so the checks are off");
    end
  end

  assign armed = rst_n && armed_q;

  // The properties span cycles through flops that the reset clears, because
  // the gated clock does not run in reset and a past value kept by the tool
  // would outlive it
  logic key_q1;
  logic key_q2;
  logic own_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q1 <= 1'b0;
      key_q2 <= 1'b0;
      own_slot_q <= 1'b0;
    end else begin
      key_q1 <= iss_kind == PCL_KIND_KEY;
      key_q2 <= key_q1;
      own_slot_q <= own_slot;
    end
  end

  // Keys at least three cycles apart
  a_key_spacing :
  assert property (@(posedge clk) disable iff (!armed)
      iss_kind == PCL_KIND_KEY |-> !key_q1 && !key_q2)
  else $error("keys on the issue bus less than 3 cycles apart");

  a_busy :
  assert property (@(posedge clk) disable iff (!armed) own_slot_q |-> tri_busy)
  else $error("tri_busy low with a slot in the unit");

  // Every slot meets each level at that level's stage, reads and writes
  // alike, so that keys and tokens reach every level in issue order
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam STAGE = FIRST_STAGE + LEVEL_STAGES * l;

    logic cs;
    logic we;
    logic [PCL_TRIE_INDEX_W-1:0] addr;
    logic key;
    logic mine;
    logic [PCL_TRIE_INDEX_W-1:0] index;

    assign cs = level_cs[l];
    assign we = level_we[l];
    if (l == 0) begin : g_top
      assign addr = PCL_TRIE_INDEX_W'(level0_addr);
    end else begin : g_node
      assign addr = PCL_TRIE_INDEX_W'(level_addr[(l-1)*NODE_ADDR_W+:NODE_ADDR_W]);
    end
    assign key   = kind_h[STAGE] == PCL_KIND_KEY;
    assign mine  = level_h[STAGE] == PCL_TRIE_LEVEL_W'(l);
    assign index = index_h[STAGE];

    a_write :
    assert property (@(posedge clk) disable iff (!armed)
        kind_h[STAGE] == PCL_KIND_TWRITE && mine |-> cs && we && addr == index)
    else $error("level %0d: TWRITE of entry %0h not written at stage %0d", l, index, STAGE);

    a_read :
    assert property (@(posedge clk) disable iff (!armed)
        kind_h[STAGE] == PCL_KIND_TREAD && mine |-> cs && !we && addr == index)
    else $error("level %0d: TREAD of entry %0h not read at stage %0d", l, index, STAGE);

    a_key_reads :
    assert property (@(posedge clk) disable iff (!armed) key |-> !(cs && we))
    else $error("level %0d written by a key", l);

    a_select_explained :
    assert property (@(posedge clk) disable iff (!armed)
        cs |-> key || ((kind_h[STAGE] == PCL_KIND_TREAD || kind_h[STAGE] == PCL_KIND_TWRITE) && mine))
    else $error("level %0d selected with no slot that uses it at stage %0d", l, STAGE);

    if (l == 0) begin : g_entry
      a_key_entry :
      assert property (@(posedge clk) disable iff (!armed)
          key |-> cs && !we && addr == PCL_TRIE_INDEX_W'(top_h[STAGE]))
      else $error("level 0: key did not read entry %0h at stage %0d", top_h[STAGE], STAGE);
    end
  end

endmodule

bind al_pcl_trie al_pcl_trie_chk #(
    .NODES(NODES)
) u_trie_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iss_kind(iss_kind),
    .iss_addr(iss_addr),
    .iss_loc(iss_loc),
    .tri_busy(tri_busy),
    .level_cs({
      g_level[6].u_level.u_ram.ram_cs,
      g_level[5].u_level.u_ram.ram_cs,
      g_level[4].u_level.u_ram.ram_cs,
      g_level[3].u_level.u_ram.ram_cs,
      g_level[2].u_level.u_ram.ram_cs,
      g_level[1].u_level.u_ram.ram_cs,
      u_level0.u_ram.ram_cs
    }),
    .level_we({
      g_level[6].u_level.u_ram.ram_we,
      g_level[5].u_level.u_ram.ram_we,
      g_level[4].u_level.u_ram.ram_we,
      g_level[3].u_level.u_ram.ram_we,
      g_level[2].u_level.u_ram.ram_we,
      g_level[1].u_level.u_ram.ram_we,
      u_level0.u_ram.ram_we
    }),
    .level0_addr(u_level0.u_ram.ram_addr),
    .level_addr({
      g_level[6].u_level.u_ram.ram_addr,
      g_level[5].u_level.u_ram.ram_addr,
      g_level[4].u_level.u_ram.ram_addr,
      g_level[3].u_level.u_ram.ram_addr,
      g_level[2].u_level.u_ram.ram_addr,
      g_level[1].u_level.u_ram.ram_addr
    })
);
