// Row hash of an exact-table key, the remainder of the key modulo POLY
module al_pcl_hash (
    hash_key,
    hash_row
);

  `include "al_pcl_defs.vh"

  // Low coefficients of the generator, whose x^9 term is implied
  parameter [PCL_EXACT_ROW_W-1:0] POLY = PCL_HASH_POLY0;

  localparam ROW_BIT_W = $clog2(PCL_EXACT_ROW_W);

  input wire [PCL_KEY_W-1:0] hash_key;
  output wire [PCL_EXACT_ROW_W-1:0] hash_row;

  // Key bits that feed one remainder bit. The remainder is linear in the key,
  // so bit i of the key adds x^i mod POLY, and we collect for each remainder
  // bit the key bits whose x^i mod POLY has that coefficient set.
  function [PCL_KEY_W-1:0] row_mask;
    input [ROW_BIT_W-1:0] row_bit;
    reg [PCL_EXACT_ROW_W:0] power;
    integer key_bit;
    begin
      row_mask = {PCL_KEY_W{1'b0}};
      power = {{PCL_EXACT_ROW_W{1'b0}}, 1'b1};
      for (key_bit = 0; key_bit < PCL_KEY_W; key_bit = key_bit + 1) begin
        row_mask[key_bit] = power[row_bit];
        power = power << 1;
        if (power[PCL_EXACT_ROW_W]) begin
          power = power ^ {1'b1, POLY};
        end
      end
    end
  endfunction

  // XOR network
  genvar g;
  generate
    for (g = 0; g < PCL_EXACT_ROW_W; g = g + 1) begin : g_bit
      localparam [ROW_BIT_W-1:0] ROW_BIT = g;
      localparam [PCL_KEY_W-1:0] MASK = row_mask(ROW_BIT);
      assign hash_row[g] = ^(hash_key & MASK);
    end
  endgenerate

endmodule
