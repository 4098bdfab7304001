package bnc_ram_macro_pkg;

  // arrays up to this size stay in flip-flops
  localparam int MACRO_MIN_BITS = 4096;

  // placement halo around every macro and a fixed charge per macro for its
  // pins and routing, both in nm, so the choice favours few large macros
  localparam longint HALO_NM = 2000;
  localparam longint MACRO_CHARGE_NM2 = 200_000_000;

  localparam int MAX_FOLD = 8;

  typedef enum logic [2:0] {
    FAKERAM_2048X39,
    FAKERAM_256X256,
    FAKERAM_64X256,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_128X64
  } sram_shape_e;

  typedef enum logic [1:0] {
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46
  } regfile_shape_e;

  localparam int SRAM_SHAPES = 6;
  localparam int REGFILE_SHAPES = 3;

  typedef struct packed {
    int depth;
    int width;
    int x_nm;
    int y_nm;
  } macro_size_t;

  typedef struct packed {
    sram_shape_e shape;
    int banks;
    int slices;
  } sram_plan_t;

  typedef struct packed {
    regfile_shape_e shape;
    int fold;
    int banks;
    int slices;
  } regfile_plan_t;

  // sizes from the platform LEF
  function automatic macro_size_t sram_size(sram_shape_e shape);
    case (shape)
      FAKERAM_2048X39: return '{2048, 39, 20330, 166600};
      FAKERAM_256X256: return '{256, 256, 33250, 84000};
      FAKERAM_64X256:  return '{64, 256, 33250, 46800};
      FAKERAM_256X128: return '{256, 128, 16720, 84000};
      FAKERAM_256X64:  return '{256, 64, 16720, 42000};
      default:         return '{128, 64, 16720, 21600};
    endcase
  endfunction

  function automatic macro_size_t regfile_size(regfile_shape_e shape);
    case (shape)
      REGFILE_128X64: return '{128, 64, 8360, 33600};
      REGFILE_64X64:  return '{64, 64, 8360, 28000};
      default:        return '{32, 46, 6080, 16800};
    endcase
  endfunction

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic longint tile_cost(int x_nm, int y_nm, int count);
    return longint'(count) * ((longint'(x_nm) + 2 * HALO_NM) * (longint'(y_nm) + 2 * HALO_NM) +
                              MACRO_CHARGE_NM2);
  endfunction

  // cheapest tiling of a one-port array
  function automatic sram_plan_t sram_plan(int depth, int width);
    sram_plan_t best;
    longint best_cost;
    best_cost = -1;
    best = '{FAKERAM_2048X39, 1, 1};
    for (int index = 0; index < SRAM_SHAPES; index++) begin
      sram_shape_e shape;
      macro_size_t size;
      int banks;
      int slices;
      longint cost;
      shape  = sram_shape_e'(index);
      size   = sram_size(shape);
      banks  = ceil_div(depth, size.depth);
      slices = ceil_div(width, size.width);
      cost   = tile_cost(size.x_nm, size.y_nm, banks * slices);
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best = '{shape, banks, slices};
      end
    end
    return best;
  endfunction

  // cheapest tiling of a one-read-one-write array. A fold of F places F words
  // side by side in one row and writes one of them under the write mask.
  function automatic regfile_plan_t regfile_plan(int depth, int width);
    regfile_plan_t best;
    longint best_cost;
    best_cost = -1;
    best = '{REGFILE_128X64, 1, 1, 1};
    for (int index = 0; index < REGFILE_SHAPES; index++) begin
      for (int fold = 1; fold <= MAX_FOLD && fold < depth; fold = fold * 2) begin
        regfile_shape_e shape;
        macro_size_t size;
        int banks;
        int slices;
        longint cost;
        shape  = regfile_shape_e'(index);
        size   = regfile_size(shape);
        banks  = ceil_div(ceil_div(depth, fold), size.depth);
        slices = ceil_div(fold * width, size.width);
        cost   = tile_cost(size.x_nm, size.y_nm, banks * slices);
        if (best_cost < 0 || cost < best_cost) begin
          best_cost = cost;
          best = '{shape, fold, banks, slices};
        end
      end
    end
    return best;
  endfunction

endpackage
