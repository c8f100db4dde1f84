// Drop reason cover points of the test plan at the ports of al_ras
module al_ras_cov (
    clk,
    rst_n,
    ras_stat_drop_valid,
    ras_stat_drop_id,
    ras_stat_note_valid,
    ras_stat_note_id
);

  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ras_stat_drop_valid;
  input wire [AL_STAT_ID_W-1:0] ras_stat_drop_id;
  input wire ras_stat_note_valid;
  input wire [AL_STAT_ID_W-1:0] ras_stat_note_id;

  function automatic ras_counts(input [AL_STAT_ID_W-1:0] id);
    ras_counts = (ras_stat_drop_valid && ras_stat_drop_id == id) ||
        (ras_stat_note_valid && ras_stat_note_id == id);
  endfunction

  // Same names as in al_top_chk, so the report adds the hits up
  /* verilator lint_off SYNCASYNCNET */
  c_drop_ras_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_MALFORMED));
  c_drop_ras_not_esp :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_NOT_ESP));
  c_drop_ras_frag_off :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_FRAG_OFF));
  c_drop_ras_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_DUPLICATE));
  c_drop_ras_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_OVERLAP));
  c_drop_ras_too_many :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_TOO_MANY));
  c_drop_ras_too_large :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_TOO_LARGE));
  c_drop_ras_end :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_END));
  c_drop_ras_evicted :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_EVICTED));
  c_drop_ras_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_TIMEOUT));
  c_drop_ras_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_NO_ROOM));
  c_drop_ras_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) ras_counts(AL_ST_RAS_POISONED));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind al_ras al_ras_cov u_al_ras_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ras_stat_drop_valid(ras_stat_drop_valid),
    .ras_stat_drop_id(ras_stat_drop_id),
    .ras_stat_note_valid(ras_stat_note_valid),
    .ras_stat_note_id(ras_stat_note_id)
);
