class mnc_model_layer;

  int unsigned     row;
  int unsigned     deg_class;
  int unsigned     ext_col;
  mnc_model_edge_t edges     [$];

  function new(int unsigned row_index = 0, int unsigned class_index = 0,
               int unsigned ext_index = NoExtCol);
    row       = row_index;
    deg_class = class_index;
    ext_col   = ext_index;
  endfunction

  function int unsigned degree();
    return edges.size();
  endfunction

  function int unsigned col(int unsigned e);
    return int'(edges[e].col);
  endfunction

  // shift used by the decoder, V mod Zc
  function int unsigned shift(int unsigned e, int unsigned zc);
    return int'(edges[e].shift[lift_set(zc)]) % zc;
  endfunction

endclass
