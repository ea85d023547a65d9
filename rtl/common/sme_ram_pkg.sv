// Tile geometry and row-group latencies of the RAM wrappers
package sme_ram_pkg;

  // tiles
  localparam int unsigned RegfileTileWidth = 64;
  localparam int unsigned RegfileTileDepth = 128;
  localparam int unsigned WideTileWidth = 256;
  localparam int unsigned WideTileDepth = 256;
  localparam int unsigned DeepTileWidth = 39;
  localparam int unsigned DeepTileDepth = 2048;

  // Macro areas from the kit's Liberty, in thousandths of a square micron
  localparam longint unsigned WideArea = 2751883;
  localparam longint unsigned DeepArea = 3353857;

  // every register of a write tree drives at most this many registers of the next level
  localparam int unsigned RamTreeFanout = 4;
  localparam int unsigned MaxGroupRows = 8;

  // added cycles of a grouped read: the read address copies and the group register
  localparam int unsigned GroupReadExtra = 2;

  function automatic bit prefer_deep(longint unsigned width, longint unsigned depth);
    longint unsigned wide_width = longint'(WideTileWidth);
    longint unsigned wide_depth = longint'(WideTileDepth);
    longint unsigned deep_width = longint'(DeepTileWidth);
    longint unsigned deep_depth = longint'(DeepTileDepth);
    longint unsigned wide_tiles = ((width + wide_width - 1) / wide_width) *
        ((depth + wide_depth - 1) / wide_depth);
    longint unsigned deep_tiles = ((width + deep_width - 1) / deep_width) *
        ((depth + deep_depth - 1) / deep_depth);
    return deep_tiles * DeepArea < wide_tiles * WideArea;
  endfunction

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // levels of a write tree that reaches the given number of groups
  function automatic int unsigned tree_levels(int unsigned groups);
    int unsigned levels = 0;
    int unsigned reach = 1;
    for (int unsigned level = 0; level < 32; level++) begin
      if (reach < groups) begin
        reach  = reach * RamTreeFanout;
        levels = levels + 1;
      end
    end
    return levels;
  endfunction

  // registers of the given tree level, level 1 being next to the ports
  function automatic int unsigned tree_nodes(int unsigned groups, int unsigned levels,
                                             int unsigned level);
    int unsigned span = 1;
    for (int unsigned step = 0; step < 32; step++) begin
      if (step < levels - level) begin
        span = span * RamTreeFanout;
      end
    end
    return ceil_div(groups, span);
  endfunction

  // first register of the given level in a tree's flat list of registers
  function automatic int unsigned tree_offset(int unsigned groups, int unsigned levels,
                                              int unsigned level);
    int unsigned offset = 0;
    for (int unsigned earlier = 1; earlier < 32; earlier++) begin
      if (earlier < level) begin
        offset = offset + tree_nodes(groups, levels, earlier);
      end
    end
    return offset;
  endfunction

  // two-port arrays
  function automatic int unsigned ram_1r1w_tile_rows(int unsigned depth);
    return ceil_div(depth, RegfileTileDepth);
  endfunction

  function automatic int unsigned ram_1r1w_groups(int unsigned depth, int unsigned group_rows);
    return ceil_div(ram_1r1w_tile_rows(depth), group_rows);
  endfunction

  function automatic int unsigned ram_1r1w_write_latency(int unsigned depth,
                                                         int unsigned group_rows);
    return tree_levels(ram_1r1w_groups(depth, group_rows));
  endfunction

  // A single group may still be built grouped, which lets a small build keep the stage plan of
  // the large ones.
  function automatic int unsigned ram_1r1w_read_latency(int unsigned depth,
                                                        int unsigned group_rows);
    return ram_1r1w_groups(depth, group_rows) > 1 ? 1 + GroupReadExtra : 1;
  endfunction

  // single-port arrays
  function automatic int unsigned ram_1rw_tile_rows(int unsigned width, int unsigned depth);
    return ceil_div(depth,
                    prefer_deep(longint'(width), longint'(depth)) ? DeepTileDepth : WideTileDepth);
  endfunction

  function automatic int unsigned ram_1rw_groups(int unsigned width, int unsigned depth,
                                                 int unsigned group_rows);
    return ceil_div(ram_1rw_tile_rows(width, depth), group_rows);
  endfunction

  function automatic int unsigned ram_1rw_write_latency(int unsigned width, int unsigned depth,
                                                        int unsigned group_rows);
    return tree_levels(ram_1rw_groups(width, depth, group_rows));
  endfunction

  function automatic int unsigned ram_1rw_read_latency(int unsigned width, int unsigned depth,
                                                       int unsigned group_rows);
    int unsigned levels = ram_1rw_write_latency(width, depth, group_rows);
    return levels > 0 ? levels + GroupReadExtra : 1;
  endfunction

endpackage
