// tile choice shared by the memory wrappers, included inside the module after
// its own tile_depth, tile_width and tile_area functions and TILE_KINDS

function integer bits_for;
  input integer count;
  integer value;
  begin
    bits_for = 1;
    for (value = 2; value < count; value = value * 2) bits_for = bits_for + 1;
  end
endfunction

function integer tile_count;
  input integer kind;
  begin
    tile_count = ((DEPTH + tile_depth(kind) - 1) / tile_depth(kind)) *
        ((WIDTH + tile_width(kind) - 1) / tile_width(kind));
  end
endfunction

function integer tiled_area;
  input integer kind;
  begin
    tiled_area = tile_count(kind) * tile_area(kind);
  end
endfunction

// the smallest macro area, and on a tie the fewer tiles
function integer best_tile;
  input integer unused;
  integer kind;
  begin
    best_tile = 0;
    for (kind = 1; kind < TILE_KINDS; kind = kind + 1)
    if ((tiled_area(kind) < tiled_area(best_tile)) ||
        ((tiled_area(kind) == tiled_area(best_tile)) && (tile_count(kind) < tile_count(best_tile))))
      best_tile = kind;
  end
endfunction
