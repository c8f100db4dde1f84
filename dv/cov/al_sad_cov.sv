// Command status cover points of the test plan at the ports of al_sad
module al_sad_cov (
    clk,
    rst_n,
    sad_cmd_done,
    sad_cmd_status
);

  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sad_cmd_done;
  input wire [AL_CMDST_W-1:0] sad_cmd_status;

  // Same names as in al_top_chk, so the report adds the hits up
  /* verilator lint_off SYNCASYNCNET */
  c_cmd_ok :
  cover property (@(posedge clk) disable iff (!rst_n) sad_cmd_done &&
      sad_cmd_status == AL_CMDST_OK);
  c_cmd_busy :
  cover property (@(posedge clk) disable iff (!rst_n) sad_cmd_done &&
      sad_cmd_status == AL_CMDST_BUSY);
  c_cmd_dup_spi :
  cover property (@(posedge clk) disable iff (!rst_n) sad_cmd_done &&
      sad_cmd_status == AL_CMDST_DUP_SPI);
  c_cmd_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) sad_cmd_done &&
      sad_cmd_status == AL_CMDST_TABLE_FULL);
  c_cmd_not_valid :
  cover property (@(posedge clk) disable iff (!rst_n) sad_cmd_done &&
      sad_cmd_status == AL_CMDST_NOT_VALID);
  c_cmd_bad_arg :
  cover property (@(posedge clk) disable iff (!rst_n) sad_cmd_done &&
      sad_cmd_status == AL_CMDST_BAD_ARG);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind al_sad al_sad_cov u_al_sad_cov (
    .clk(clk),
    .rst_n(rst_n),
    .sad_cmd_done(sad_cmd_done),
    .sad_cmd_status(sad_cmd_status)
);
