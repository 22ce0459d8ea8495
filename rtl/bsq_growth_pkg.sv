// Growth engine list entries and vertex index arithmetic
package bsq_growth_pkg;
  import bsq_pkg::*;

  // A vertex index is {t * 18 + y, x}, so a neighbor is a constant offset
  // away and an entry of the frontier or fusion list fits 21 bits
  localparam int unsigned RowIdxW = 10;
  localparam int unsigned IdxW = RowIdxW + XW;
  localparam int unsigned LayerRows = RowsMax;

  typedef logic [IdxW-1:0] idx_t;

  // Fusion entry code of a boundary edge
  localparam idx_t BoundaryIdx = '1;

  // The helpers take whole configuration structs and use some fields
  /* verilator lint_off UNUSEDSIGNAL */

  // List entries a 64-bit word holds: a label and a vertex index each
  function automatic int unsigned entries_per_word(cfg_t cfg);
    return ListWordW / (int'(cfg.label_w) + IdxW);
  endfunction

  // The frontier list holds at most what its banks hold
  function automatic int unsigned frontier_cap(cfg_t cfg);
    int unsigned fits;
    fits = ListBanks * list_bank_depth(cfg) * entries_per_word(cfg);
    return (fits < int'(cfg.frontier_depth)) ? fits : int'(cfg.frontier_depth);
  endfunction

  // Inputs of the frontier list's push group: an entry's pushback and six
  // absorbs, and without the predecoder two skipped entries after them
  function automatic int unsigned push_inputs(cfg_t cfg);
    return cfg.predecode ? 7 : 9;
  endfunction

  // Words of the fusion list's register file, a power of two
  function automatic int unsigned fusion_words(cfg_t cfg);
    int unsigned need;
    int unsigned words;
    need  = (int'(cfg.fusion_depth) + entries_per_word(cfg) - 1) / entries_per_word(cfg);
    words = 1;
    while (words < need) words = words * 2;
    return words;
  endfunction

  // Half of a pair edge's weight, rounded up
  function automatic logic [GrowW-1:0] half_up(logic [WeightW-1:0] weight);
    return GrowW'((3'(weight) + 3'd1) >> 1);
  endfunction

  function automatic idx_t vtx_to_idx(vtx_t v);
    logic [RowIdxW-1:0] row;
    row = (RowIdxW'(v.t) << 4) + (RowIdxW'(v.t) << 1) + RowIdxW'(v.y);
    return {row, v.x};
  endfunction

  // The layer is the row over 18, taken as half the row times 57 over 512
  // with two adds. That is exact for every row of RowIdxW bits.
  function automatic vtx_t idx_to_vtx(idx_t i);
    logic [RowIdxW-1:0] row;
    logic [RowIdxW+5:0] half;
    logic [RowIdxW+5:0] product;
    logic [RowIdxW-1:0] layer;
    logic [RowIdxW-1:0] rest;
    vtx_t v;
    row = i[IdxW-1:XW];
    half = (RowIdxW + 6)'(row >> 1);
    product = (half << 6) - (half << 3) + half;
    layer = RowIdxW'(product >> 9);
    rest = row - ((layer << 4) + (layer << 1));
    v.t = LayerW'(layer);
    v.y = YW'(rest);
    v.x = i[XW-1:0];
    return v;
  endfunction

  // Row parity against the basis picks the column offsets of space slots
  function automatic logic idx_rho(idx_t i, logic basis);
    return i[XW] ^ basis;
  endfunction

  function automatic idx_t nbr_idx(idx_t i, int unsigned slot, logic rho);
    idx_t up;
    idx_t down;
    up   = i - idx_t'(RowStride);
    down = i + idx_t'(RowStride);
    case (slot)
      0: return rho ? up - idx_t'(1) : up;
      1: return rho ? up : up + idx_t'(1);
      2: return rho ? down - idx_t'(1) : down;
      3: return rho ? down : down + idx_t'(1);
      4: return i - idx_t'(LayerRows * RowStride);
      default: return i + idx_t'(LayerRows * RowStride);
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
