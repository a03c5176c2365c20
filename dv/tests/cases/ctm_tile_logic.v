// Tile capture logic

module ctm_tile_logic (
    input  wire [15:0] a,
    input  wire [15:0] b,
    output wire [15:0] y
);

  // Mix each flop with its chain neighbours and the next cell down the chain
  genvar i;
  generate
    for (i = 0; i < 16; i = i + 1) begin : g_bit
      assign y[i] = (a[i] ^ b[(i+5)%16]) | (a[(i+1)%16] & ~b[i]);
    end
  endgenerate

endmodule
