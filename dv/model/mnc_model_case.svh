// one generated case folder: params.txt and the .hex files beside it
class mnc_model_case;

  string        dir;
  string        name;
  int           params[string];
  byte unsigned llr            [$];
  byte unsigned llr2           [$];
  byte unsigned tb             [$];
  byte unsigned info           [$];
  byte unsigned circ           [$];
  byte unsigned hard           [$];

  // 16 bytes a line as one word, byte 0 in the low bits, a comment line allowed
  static function int read_hex(string path, ref byte unsigned data[$]);
    int            fd;
    string         line;
    logic  [127:0] word;
    data.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) != 1) continue;
      for (int b = 0; b < 16; b++) data.push_back(word[8*b+:8]);
    end
    $fclose(fd);
    return 0;
  endfunction

  // names listed one a line
  static function int read_list(string path, ref string names[$]);
    int    fd;
    string line;
    string word;
    names.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s", word) == 1 && word.substr(0, 1) != "//") names.push_back(word);
    end
    $fclose(fd);
    return 0;
  endfunction

  function int load(string folder, string case_name);
    int    fd;
    string line;
    string key;
    string value;
    dir  = folder;
    name = case_name;
    params.delete();
    fd = $fopen({folder, "/", case_name, "/params.txt"}, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s %s", key, value) != 2 || key.substr(0, 1) == "//") continue;
      params[key] = value.atoi();
    end
    $fclose(fd);
    if (read_hex({folder, "/", case_name, "/llr.hex"}, llr) != 0) return -2;
    void'(read_hex({folder, "/", case_name, "/tb.hex"}, tb));
    void'(read_hex({folder, "/", case_name, "/info.hex"}, info));
    void'(read_hex({folder, "/", case_name, "/circ.hex"}, circ));
    void'(read_hex({folder, "/", case_name, "/llr2.hex"}, llr2));
    void'(read_hex({folder, "/", case_name, "/hard.hex"}, hard));
    return 0;
  endfunction

  function int get(string key);
    if (!params.exists(key)) begin
      $error("case %s: parameter %s missing", name, key);
      return 0;
    end
    return params[key];
  endfunction

  function mnc_desc_t desc(longint unsigned in_addr, longint unsigned out_addr,
                           longint unsigned harq_addr);
    mnc_desc_t d;
    d              = '0;
    d.op           = OpDecode;
    d.bg           = (get("bg") == 2) ? ModelBg2 : ModelBg1;
    d.crc16        = get("crc16") != 0;
    d.rv           = 2'(get("rv"));
    d.qm           = 4'(get("qm"));
    d.max_iter     = IterWidth'(get("max_iter"));
    d.zc           = ZcWidth'(get("zc"));
    d.kprime       = KWidth'(get("kprime"));
    d.early_term   = get("early_term") != 0;
    d.filler       = KWidth'(get("filler"));
    d.ncb          = NcbWidth'(get("ncb"));
    d.num_cb       = CbWidth'(get("num_cb"));
    d.e1_first     = CbWidth'(get("e1_first"));
    d.e0           = EWidth'(get("e0"));
    d.e1           = EWidth'(get("e1"));
    d.in_addr_lo   = in_addr[31:0];
    d.in_addr_hi   = in_addr[39:32];
    d.out_addr_lo  = out_addr[31:0];
    d.out_addr_hi  = out_addr[39:32];
    d.harq_addr_lo = harq_addr[31:0];
    d.harq_addr_hi = harq_addr[39:32];
    return d;
  endfunction

  function void place(ref mnc_model_mem_t mem, input longint unsigned in_addr);
    for (int unsigned i = 0; i < get("llr_bytes"); i++) mem[in_addr+64'(i)] = llr[i];
  endfunction

  // information bit k of block r, from info.hex or hard.hex
  function bit block_bit(const ref byte unsigned data[$], input int unsigned r,
                         input int unsigned k);
    int unsigned k_bits;
    int unsigned stride;
    k_bits = bg_info_cols((get("bg") == 2) ? ModelBg2 : ModelBg1) * get("zc");
    stride = ((k_bits + 127) / 128) * 16;
    return data[r*stride+k/8][k%8];
  endfunction

  function bit info_bit(int unsigned r, int unsigned k);
    return block_bit(info, r, k);
  endfunction

  function bit hard_bit(int unsigned r, int unsigned k);
    return block_bit(hard, r, k);
  endfunction

  // normalization registers of the case, reset values where it gives none
  function mnc_ctrl_t ctrl();
    mnc_ctrl_t   value;
    int unsigned word;
    value = default_ctrl();
    if (params.exists("alpha0")) begin
      word = params["alpha0"];
      value.alpha[1:0] = word;
    end
    if (params.exists("alpha1")) begin
      word = params["alpha1"];
      value.alpha[3:2] = word;
    end
    if (params.exists("thresh")) begin
      word = params["thresh"];
      value.thresh = word[23:0];
    end
    return value;
  endfunction

  // reset values of the normalization registers
  static function mnc_ctrl_t default_ctrl();
    mnc_ctrl_t value;
    value       = '0;
    value.alpha = ModelAlphaReset;
    value.thresh[0] = 8'd8;
    value.thresh[1] = 8'd32;
    value.thresh[2] = 8'd96;
    return value;
  endfunction

endclass
