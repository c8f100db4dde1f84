// Reset synchronizer, asserts asynchronously and releases on the clock
module al_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg meta_q;
  reg release_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q    <= 1'b0;
      release_q <= 1'b0;
    end else begin
      meta_q    <= 1'b1;
      release_q <= meta_q;
    end
  end

  assign rst_n_out = release_q;

endmodule
