// Internal types and pipeline stage numbers of the blend array.
package dgs_raster_pkg;

  import dgs_pkg::*;

  // FIXED-POINT FORMATS
  localparam int unsigned QW = 44;  // polynomial word, signed
  localparam int unsigned QFrac = 28;  // fraction bits relative to the splat scale 2^K
  localparam int unsigned YW = 28;  // q*log2(e)/2 at the lane, 6 integer bits
  localparam int unsigned YFrac = 22;
  localparam int unsigned ShiftW = 6;
  localparam int signed KMin = -26;
  localparam int signed KMax = 22;
  localparam int unsigned MW = 27;  // exp mantissa, 26 fraction bits
  localparam int unsigned ScaleLat = 4;  // splat scale to lane words
  localparam int unsigned OutTiles = 8;  // finished tiles held for the tile writer, 128 RAM words

  localparam fp32_t FpOne = 32'h3f80_0000;
  localparam fp32_t FpHalfLog2e = 32'h3f38_aa3b;  // log2(e)/2

  typedef logic signed [QW-1:0] qword_t;
  typedef logic [$clog2(TileDim)-1:0] pixel_pos_t;  // column or row within a tile

  typedef struct packed {
    qword_t c00;
    qword_t c10;
    qword_t c01;
    qword_t c20;
    qword_t c11;
    qword_t c02;
  } coef_t;

  // Polynomial of one lane row, rebased to the row's first pixel row, in the
  // pixel column i only: q(i) = c00 + c10 i + c20 i^2
  typedef struct packed {
    qword_t c00;
    qword_t c10;
    qword_t c20;
  } row_coef_t;

  // Setup result, one per splat
  typedef struct packed {
    coef_t                coef;
    qword_t               k2;        // support level in polynomial units
    logic [ShiftW-1:0]    shift;     // right shift from {Q, 16'b0} to y
    logic                 in_range;  // clear when the splat cannot touch the tile
    logic [UFloat19W-1:0] opacity;
    fp32_t                red;
    fp32_t                green;
    fp32_t                blue;
    fp32_t                depth;
  } setup_t;

  // Per slot control, shared by every lane
  typedef struct packed {
    logic       item;     // a splat of the tile occupies the slot
    logic       first;    // splat 0 of the tile
    logic       second;   // splat 1 of the tile
    logic       parity;   // splat index bit 0
    logic       marker;   // tile boundary, pixel state is reset before the item
    logic       capture;  // the boundary ends a tile whose state goes to the output bank
    logic       live;     // slot belongs to a started tile
    logic [1:0] phase;    // pixel group within the lane
    tile_seq_t  seq;
  } ctl_t;

  // ARRAY TREE
  // The shell's broadcast register, the row rebase's product register and its
  // two sum registers, then the row's own input register, which is lane stage 0.
  localparam int unsigned RowLanes = TileDim;
  localparam int unsigned FeedLat = 4;
  localparam int unsigned TreeLat = FeedLat + 1;  // setup output to lane stage 0
  localparam int unsigned SetupLat = 23;

  // FLUSH TREE
  // A port register and a copy per group of loads, so the setup, the central
  // slot control, the output buffer and the feeds all take the flush this many
  // clocks after the port and are empty in the clock after.
  localparam int unsigned FlushLat = 2;

  // LANE STAGES, counted in clocks from the row's coefficient register: the
  // lane's input register, column products, q, support and y, table, products,
  // mantissa, alpha product, alpha rounding, cap and floor
  localparam int unsigned StQ = 3;
  localparam int unsigned StM = StQ + 4;
  localparam int unsigned StAlpha = StM + 3;
  localparam int unsigned StF = StAlpha + FpAddLat;
  localparam int unsigned StP = StF + FpMulLat;
  localparam int unsigned StT = StP + FpMulLat;
  localparam int unsigned StTerm = StT + 1;
  localparam int unsigned StW = StTerm + FpMulLat;
  localparam int unsigned StX = StW + FpMulLat;
  localparam int unsigned StAcc = StX + FpAddLat;
  localparam int unsigned Stages = StAcc + 1;

  // Finished sums of one pixel before the even and odd chains are joined
  typedef struct packed {
    fp32_t [3:0] even;  // red, green, blue, depth sum at index 0..3
    fp32_t [3:0] odd;
  } acc_pair_t;

endpackage
