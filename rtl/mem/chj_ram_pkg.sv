// RAM macro choice

package chj_ram_pkg;

  typedef enum logic {
    RAM_1P   = 1'b0,
    RAM_1R1W = 1'b1
  } ram_kind_e;

  typedef struct packed {
    logic        use_macros;
    logic [31:0] shape;
    logic [31:0] depth;
    logic [31:0] width;
  } ram_choice_t;

  // An array of over FLOP_LIMIT_BITS always uses macros, because the flow refuses a larger
  // inferred memory. An array of MACRO_MIN_DEPTH rows or more uses them too when its flops would
  // take more area than the macros, at FLOP_BIT_AREA hundredths of um^2 per bit for a flop with
  // its share of the write and read muxes.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int MACRO_MIN_DEPTH = 32;
  localparam int FLOP_BIT_AREA = 50;

  // Every macro also counts MACRO_WEIGHT um^2, a weight that favours fewer and larger macros for
  // placement and power hookup.
  localparam int MACRO_WEIGHT = 250;

  // Macro shapes in the order of the wrappers' cases, with each footprint plus a 2 um halo in
  // um^2
  // verilog_format: off
  localparam int SHAPES_1P = 13;
  localparam int DEPTH_1P[SHAPES_1P] = '{
      2048,  256,  256,  256,  128,   64,   64,   64,   64,  256,  256,   32,  512
  };
  localparam int WIDTH_1P[SHAPES_1P] = '{
        39,  256,   32,   34,   64,  256,   21,   25,   28,   64,  128,   46,    8
  };
  localparam int AREA_1P[SHAPES_1P] = '{
      4151, 3278,  569,  595,  530, 1892,  145,  171,  186,  953, 1823,  153,  376
  };

  localparam int SHAPES_1R1W = 3;
  localparam int DEPTH_1R1W[SHAPES_1R1W] = '{ 64, 128,  32};
  localparam int WIDTH_1R1W[SHAPES_1R1W] = '{ 64,  64,  46};
  localparam int AREA_1R1W[SHAPES_1R1W] = '{396, 465, 210};
  // verilog_format: on

  function automatic int macro_tiles(int depth, int width, int macro_depth, int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Choose flops or macros for a depth x width array, and the macro shape
  // The shape with the smallest placed area wins, then the one with the fewest macros.
  function automatic ram_choice_t ram_choice(ram_kind_e kind, int depth, int width);
    ram_choice_t choice;
    int          shapes;
    int          best_tiles;
    int          best_area;
    int          shape_depth;
    int          shape_width;
    int          shape_area;
    int          shape_tiles;

    shapes = kind == RAM_1P ? SHAPES_1P : SHAPES_1R1W;
    choice = '0;
    best_tiles = 0;
    best_area = 0;
    for (int shape = 0; shape < shapes; shape++) begin
      if (kind == RAM_1P) begin
        shape_depth = DEPTH_1P[shape];
        shape_width = WIDTH_1P[shape];
        shape_area  = AREA_1P[shape];
      end else begin
        shape_depth = DEPTH_1R1W[shape];
        shape_width = WIDTH_1R1W[shape];
        shape_area  = AREA_1R1W[shape];
      end
      shape_tiles = macro_tiles(depth, width, shape_depth, shape_width);
      shape_area  = shape_tiles * (shape_area + MACRO_WEIGHT);
      if (shape == 0 || shape_area < best_area
          || (shape_area == best_area && shape_tiles < best_tiles)) begin
        choice.shape = 32'(shape);
        choice.depth = 32'(shape_depth);
        choice.width = 32'(shape_width);
        best_tiles = shape_tiles;
        best_area = shape_area;
      end
    end

    choice.use_macros = depth * width > FLOP_LIMIT_BITS
        || (depth >= MACRO_MIN_DEPTH && depth * width * FLOP_BIT_AREA > best_area * 100);
    return choice;
  endfunction

endpackage
