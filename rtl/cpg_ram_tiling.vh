// Macro choice of the RAM tiles, included inside the body of a tiling module
//
// The module gives its macro table as KINDS, WRITE_MASK and the functions
// macro_depth, macro_width, macro_x_nm and macro_y_nm of a macro kind. We
// count each tile by its footprint with the placement halo plus a fixed share
// for its pins and routing, so a few large macros win over many small ones.
// Areas are in 0.01 um2. The file has no include guard, because each module
// that includes it needs its own copy of the functions.

localparam HALO_UM = 2;
localparam FIXED_COST = 100000;

function integer ceil_div(input integer numerator, input integer denominator);
  ceil_div = (numerator + denominator - 1) / denominator;
endfunction

// Words per macro word, a power of 2. Only macros with a bit write mask can
// hold more than one, since a write must leave the other words alone.
function integer pick_lanes(input integer kind, input integer width);
  integer word_w;
  begin
    word_w = macro_width(kind);
    pick_lanes = 1;
    while (WRITE_MASK && (2 * pick_lanes * width <= word_w)) begin
      pick_lanes = 2 * pick_lanes;
    end
  end
endfunction

function integer tile_cost(input integer kind, input integer width, input integer depth);
  integer footprint;
  integer lanes;
  begin
    footprint = ((macro_x_nm(kind) + 2000 * HALO_UM) / 100) *
        ((macro_y_nm(kind) + 2000 * HALO_UM) / 100);
    lanes = pick_lanes(kind, width);
    tile_cost = ceil_div(ceil_div(depth, lanes), macro_depth(kind)) *
        ceil_div(lanes * width, macro_width(kind)) * (footprint + FIXED_COST);
  end
endfunction

function integer pick_kind(input integer width, input integer depth);
  integer kind;
  begin
    pick_kind = 0;
    for (kind = 1; kind < KINDS; kind = kind + 1) begin
      if (tile_cost(kind, width, depth) < tile_cost(pick_kind, width, depth)) begin
        pick_kind = kind;
      end
    end
  end
endfunction
