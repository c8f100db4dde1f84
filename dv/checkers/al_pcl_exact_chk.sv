// Bound assertions for al_pcl_exact

// disable iff samples the reset on the clock, which the design resets asynchronously
/* verilator lint_off SYNCASYNCNET */
module al_pcl_exact_chk #(
    parameter ROWS = 512
) (
    clk,
    rst_n,
    iss_kind,
    iss_key,
    iss_loc,
    exa_busy,
    mem_cs,
    mem_we,
    mem_addr
);

  `include "al_pcl_defs.vh"

  localparam MEMS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;
  localparam ROW_W = $clog2(ROWS);

  // Every slot meets the four entry memories in the cycle after issue
  localparam STAGE = 1;

  input logic clk;
  input logic rst_n;
  input logic [PCL_KIND_W-1:0] iss_kind;
  input logic [PCL_KEY_W-1:0] iss_key;
  input logic [PCL_LOC_W-1:0] iss_loc;
  input logic exa_busy;
  input logic [MEMS-1:0] mem_cs;
  input logic [MEMS-1:0] mem_we;
  input logic [MEMS*ROW_W-1:0] mem_addr;

  // Row hash of the interface document
  function automatic logic [PCL_EXACT_ROW_W-1:0] row_hash(input logic [PCL_KEY_W-1:0] key,
                                                          input logic [PCL_EXACT_ROW_W-1:0] poly);
    logic [PCL_EXACT_ROW_W:0] rem;
    rem = '0;
    for (int i = PCL_KEY_W - 1; i >= 0; i--) begin
      rem = {rem[PCL_EXACT_ROW_W-1:0], key[i]};
      if (rem[PCL_EXACT_ROW_W]) rem = rem ^ {1'b1, poly};
    end
    return rem[PCL_EXACT_ROW_W-1:0];
  endfunction

  logic own_slot;
  logic [ROW_W-1:0] loc_row;
  logic [1:0] loc_mem;

  assign own_slot = iss_kind == PCL_KIND_KEY || iss_kind == PCL_KIND_XPROBE ||
      iss_kind == PCL_KIND_XREAD || iss_kind == PCL_KIND_XWRITE || iss_kind == PCL_KIND_XCLEAR;
  assign loc_row = iss_loc[PCL_LOC_INDEX_LSB+:ROW_W];
  assign loc_mem = {iss_loc[PCL_LOC_BANK], iss_loc[PCL_LOC_WAY]};

  // Slot of the issue register, one cycle on
  logic [PCL_KIND_W-1:0] kind_q;
  logic [ROW_W-1:0] row0_q;
  logic [ROW_W-1:0] row1_q;
  logic [ROW_W-1:0] loc_row_q;
  logic [1:0] loc_mem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= PCL_KIND_NONE;
    end else begin
      kind_q <= iss_kind;
    end
  end

  always_ff @(posedge clk) begin
    row0_q <= ROW_W'(row_hash(iss_key, PCL_HASH_POLY0));
    row1_q <= ROW_W'(row_hash(iss_key, PCL_HASH_POLY1));
    loc_row_q <= loc_row;
    loc_mem_q <= loc_mem;
  end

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
  assert property (@(posedge clk) disable iff (!armed) own_slot_q |-> exa_busy)
  else $error("exa_busy low with a slot in the unit");

  // Every slot meets the four memories in the cycle after issue, reads and
  // writes alike, so that they reach each memory in issue order
  for (genvar m = 0; m < MEMS; m++) begin : g_mem
    localparam BANK = m / PCL_EXACT_WAYS;

    logic cs;
    logic we;
    logic [ROW_W-1:0] addr;
    logic [ROW_W-1:0] key_row;
    logic lookup_q;
    logic entry_q;
    logic explained;

    assign cs = mem_cs[m];
    assign we = mem_we[m];
    assign addr = mem_addr[m*ROW_W+:ROW_W];
    assign key_row = BANK == 0 ? row0_q : row1_q;
    assign lookup_q = kind_q == PCL_KIND_KEY || kind_q == PCL_KIND_XPROBE;
    assign entry_q = loc_mem_q == 2'(m);
    assign explained = lookup_q || kind_q == PCL_KIND_XCLEAR ||
        ((kind_q == PCL_KIND_XREAD || kind_q == PCL_KIND_XWRITE) && entry_q);

    a_lookup_read :
    assert property (@(posedge clk) disable iff (!armed) lookup_q |-> cs && !we && addr == key_row)
    else
      $error(
          "memory %0d: a key or probe read row %0h (cs %0d we %0d), not %0h",
          m,
          addr,
          cs,
          we,
          key_row
      );

    a_entry_read :
    assert property (@(posedge clk) disable iff (!armed)
        kind_q == PCL_KIND_XREAD && entry_q |-> cs && !we && addr == loc_row_q)
    else $error("memory %0d: XREAD of row %0h not read at stage %0d", m, loc_row_q, STAGE);

    a_entry_write :
    assert property (@(posedge clk) disable iff (!armed)
        kind_q == PCL_KIND_XWRITE && entry_q |-> cs && we && addr == loc_row_q)
    else $error("memory %0d: XWRITE of row %0h not written at stage %0d", m, loc_row_q, STAGE);

    a_row_clear :
    assert property (@(posedge clk) disable iff (!armed)
        kind_q == PCL_KIND_XCLEAR |-> cs && we && addr == loc_row_q)
    else $error("memory %0d: XCLEAR of row %0h not written at stage %0d", m, loc_row_q, STAGE);

    a_select_explained :
    assert property (@(posedge clk) disable iff (!armed) cs |-> explained)
    else $error("memory %0d selected with no slot that uses it (kind %0d)", m, kind_q);
  end

endmodule

bind al_pcl_exact al_pcl_exact_chk #(
    .ROWS(ROWS)
) u_exact_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iss_kind(iss_kind),
    .iss_key(iss_key),
    .iss_loc(iss_loc),
    .exa_busy(exa_busy),
    .mem_cs({
      g_mem[3].u_ram.ram_cs, g_mem[2].u_ram.ram_cs, g_mem[1].u_ram.ram_cs, g_mem[0].u_ram.ram_cs
    }),
    .mem_we({
      g_mem[3].u_ram.ram_we, g_mem[2].u_ram.ram_we, g_mem[1].u_ram.ram_we, g_mem[0].u_ram.ram_we
    }),
    .mem_addr({
      g_mem[3].u_ram.ram_addr,
      g_mem[2].u_ram.ram_addr,
      g_mem[1].u_ram.ram_addr,
      g_mem[0].u_ram.ram_addr
    })
);
