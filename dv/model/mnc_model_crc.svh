class mnc_model_crc;

  static function int unsigned width(mnc_model_crc_e kind);
    return (kind == CrcKind16) ? 16 : 24;
  endfunction

  static function int unsigned poly(mnc_model_crc_e kind);
    case (kind)
      CrcKind24A: return 32'h86_4CFB;
      CrcKind24B: return 32'h80_0063;
      default:    return 32'h1021;
    endcase
  endfunction

  // zero start value, no final inversion, bits in stream order
  static function int unsigned compute(input bit bits[$], int unsigned first, int unsigned count,
                                       mnc_model_crc_e kind);
    int unsigned reg_value;
    int unsigned top;
    int unsigned mask;
    bit          feedback;
    reg_value = 0;
    top       = width(kind) - 1;
    mask      = (1 << width(kind)) - 1;
    for (int unsigned i = first; i < first + count; i++) begin
      feedback  = reg_value[top] ^ bits[i];
      reg_value = (reg_value << 1) & mask;
      if (feedback) reg_value ^= poly(kind);
    end
    return reg_value;
  endfunction

  // a block with its parity passes when the remainder is zero
  static function bit check(input bit bits[$], int unsigned first, int unsigned count,
                            mnc_model_crc_e kind);
    return compute(bits, first, count, kind) == 0;
  endfunction

  // appends the parity of the first count bits, most significant first
  static function void attach(ref bit bits[$], mnc_model_crc_e kind);
    int unsigned parity;
    parity = compute(bits, 0, bits.size(), kind);
    for (int i = int'(width(kind)) - 1; i >= 0; i--) bits.push_back(parity[i]);
  endfunction

endclass
