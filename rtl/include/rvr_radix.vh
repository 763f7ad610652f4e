// Sizes derived from the RADIX parameter of the including module

localparam integer PORT_BITS = $clog2(RADIX);
localparam integer TILE_BITS = PORT_BITS / 2;
localparam integer TILE_DIM = 1 << TILE_BITS;
