// RAM wrapper macro choice

// Included in the body of pmd_ram_sp and pmd_ram_1r1w, which supply DEPTH, WIDTH,
// MACROS, MACRO_WORDS and MACRO_BITS. There is no include guard, because each
// wrapper needs its own copy.

// Pick the macro that leaves the fewest bits unused, then the fewest tiles
function automatic int unsigned pick_macro();
  longint unsigned best_waste;
  int unsigned best_tiles;
  int unsigned best;
  best_waste = '1;
  best_tiles = '1;
  best = 0;
  for (int unsigned macro = 0; macro < MACROS; macro++) begin
    int unsigned rows;
    int unsigned columns;
    longint unsigned waste;
    rows = (DEPTH + MACRO_WORDS[macro] - 1) / MACRO_WORDS[macro];
    columns = (WIDTH + MACRO_BITS[macro] - 1) / MACRO_BITS[macro];
    waste = longint'(rows) * columns * MACRO_WORDS[macro] * MACRO_BITS[macro]
        - longint'(DEPTH) * WIDTH;
    if (waste < best_waste || (waste == best_waste && rows * columns < best_tiles)) begin
      best_waste = waste;
      best_tiles = rows * columns;
      best = macro;
    end
  end
  return best;
endfunction
