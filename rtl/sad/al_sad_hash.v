// Bucket choices of an SPI in the two-choice table
module al_sad_hash (
    hash_spi,
    hash_first,
    hash_second
);

  localparam SPI_W = 32;
  localparam BUCKET_W = 8;
  localparam FOLD_W = 7;

  input wire [SPI_W-1:0] hash_spi;
  output wire [BUCKET_W-1:0] hash_first;
  output wire [BUCKET_W-1:0] hash_second;

  wire [FOLD_W-1:0] fold_first;
  wire [FOLD_W-1:0] fold_second;

  // Both folds XOR the SPI's 7-bit slices (bits 6:0, 13:7, 20:14, 27:21 and
  // the 4-bit top). The first uses them as they are. The second rotates each
  // slice by a different amount (1, 3, 5, 2) and widens the top slice by
  // repeating three of its bits. Without that the two would be the same map
  // up to a rotation, and every first bucket would pair with one second
  // bucket. As chosen the 14 bucket bits are linearly independent.
  assign fold_first = hash_spi[6:0] ^ hash_spi[13:7] ^ hash_spi[20:14] ^ hash_spi[27:21] ^
      {3'b000, hash_spi[31:28]};
  assign fold_second = {hash_spi[5:0], hash_spi[6]} ^ {hash_spi[10:7], hash_spi[13:11]} ^
      {hash_spi[15:14], hash_spi[20:16]} ^ {hash_spi[25:21], hash_spi[27:26]} ^
      {hash_spi[31:28], hash_spi[31:29]};

  assign hash_first = {1'b0, fold_first};
  assign hash_second = {1'b1, fold_second};

endmodule
