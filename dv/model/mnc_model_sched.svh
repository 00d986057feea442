// schedule of both base graphs, layers in processing order
class mnc_model_sched;

  mnc_model_layer layers[2][$];

  function void clear();
    layers[0].delete();
    layers[1].delete();
  endfunction

  function mnc_model_layer add_layer(bit bg, int unsigned row, int unsigned deg_class,
                                     int unsigned ext_col);
    mnc_model_layer layer;
    layer = new(row, deg_class, ext_col);
    layers[bg].push_back(layer);
    return layer;
  endfunction

  function int unsigned num_layers(bit bg);
    return layers[bg].size();
  endfunction

  function int unsigned num_edges(bit bg);
    int unsigned count;
    count = 0;
    for (int unsigned l = 0; l < layers[bg].size(); l++) count += layers[bg][l].degree();
    return count;
  endfunction

  // active when the layer has no extension column or that column holds a nonzero value
  function bit layer_active(bit bg, int unsigned l, bit col_active[NumColsMax]);
    int unsigned x;
    x = layers[bg][l].ext_col;
    if (x == NoExtCol) return 1'b1;
    return col_active[x];
  endfunction

  // image words as laid out in memory, header first
  function int parse_words(const ref logic [127:0] words[$]);
    int unsigned             count      [2];
    int unsigned             edge_count [2];
    int unsigned             total;
    int unsigned             base;
    int unsigned             first;
    int unsigned             degree;
    logic            [127:0] word;
    logic            [127:0] edge_word;
    mnc_model_layer          layer;
    mnc_model_edge_t         edge_entry;
    clear();
    if (words.size() == 0) return -1;
    word = words[0];
    if (word[31:0] != 32'h5343_4E4D || word[47:32] != 16'd1) return -2;
    total         = int'(word[63:48]);
    count[0]      = int'(word[71:64]);
    count[1]      = int'(word[79:72]);
    edge_count[0] = int'(word[95:80]);
    edge_count[1] = int'(word[111:96]);
    if (total != 1 + count[0] + count[1] + edge_count[0] + edge_count[1]) return -3;
    if (words.size() < total || count[0] > NumLayersMax || count[1] > NumLayersMax) return -3;

    base = 1;
    for (int bg = 0; bg < 2; bg++) begin
      for (int unsigned l = 0; l < count[bg]; l++) begin
        word   = words[base+l];
        degree = int'(word[15:8]);
        first  = int'(word[47:32]);
        if (first + degree > edge_count[bg] || degree > MaxDegree) return -4;
        layer = add_layer(bg[0], int'(word[7:0]), int'(word[23:16]), int'(word[31:24]));
        for (int unsigned e = 0; e < degree; e++) begin
          edge_word = words[base+count[bg]+first+e];
          if (edge_word[15:8] != word[7:0]) return -5;
          edge_entry.col = ColWidth'(edge_word[7:0]);
          for (int s = 0; s < NumLiftSets; s++) begin
            edge_entry.shift[s] = ShiftWidth'(edge_word[32+12*s+:12]);
          end
          layer.edges.push_back(edge_entry);
        end
      end
      base += count[bg] + edge_count[bg];
    end
    return 0;
  endfunction

  // text form of the image, one word per line, a first comment line allowed
  function int load_hex(string path);
    int            fd;
    string         line;
    logic  [127:0] word;
    logic  [127:0] words[$];
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
    return parse_words(words);
  endfunction

  // image placed in byte memory from base, as software loads it
  function int load_mem(ref mnc_model_mem_t mem, input longint unsigned base);
    logic [127:0] word;
    logic [127:0] words[$];
    int unsigned total;
    longint unsigned addr;
    total = 1;
    for (int unsigned i = 0; i < total; i++) begin
      for (int b = 0; b < 16; b++) begin
        addr = base + 64'(16 * i + b);
        word[8*b+:8] = mem.exists(addr) ? mem[addr] : 8'd0;
      end
      if (i == 0) total = int'(word[63:48]);
      words.push_back(word);
    end
    return parse_words(words);
  endfunction

  // text form: "layer BG ROW CLASS EXT" then "edge COL V0 .. V7" per edge
  function int load_text(string path);
    int              fd;
    string           line;
    string           word;
    int              bg;
    int              row;
    int              deg_class;
    int              ext_col;
    int              col;
    int              v          [NumLiftSets];
    mnc_model_layer  layer;
    mnc_model_edge_t edge_entry;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    clear();
    layer = null;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "layer") begin
        if ($sscanf(line, "%s %d %d %d %d", word, bg, row, deg_class, ext_col) != 5) begin
          $fclose(fd);
          return -2;
        end
        layer = add_layer(bg[0], row, deg_class, ext_col);
      end else if (word == "edge") begin
        if (layer == null || $sscanf(
                line,
                "%s %d %d %d %d %d %d %d %d %d",
                word,
                col,
                v[0],
                v[1],
                v[2],
                v[3],
                v[4],
                v[5],
                v[6],
                v[7]
            ) != 10) begin
          $fclose(fd);
          return -3;
        end
        edge_entry.col = ColWidth'(col);
        for (int s = 0; s < NumLiftSets; s++) edge_entry.shift[s] = ShiftWidth'(v[s]);
        layer.edges.push_back(edge_entry);
      end
    end
    $fclose(fd);
    return 0;
  endfunction

endclass
