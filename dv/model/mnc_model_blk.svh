// parameters and results of one code block
class mnc_model_blk;

  // parameters
  int unsigned     cb;
  int unsigned     num_cb;
  bit              bg;
  int unsigned     zc;
  int unsigned     ils;
  int unsigned     kprime;
  int unsigned     filler;
  int unsigned     k;
  int unsigned     n;
  int unsigned     ncb;
  int unsigned     rv;
  int unsigned     k0;
  int unsigned     qm;
  int unsigned     e;
  int unsigned     max_iter;
  bit              early_term;
  bit              harq_combine;
  bit              crc16;
  longint unsigned llr_addr;

  // results
  mnc_model_slot   slot;
  bit              hard         [$];
  int unsigned     iters;
  bit              converged;
  int unsigned     fails        [$];
  bit              crc_ok;

  function new();
    slot = new();
  endfunction

  function void set(bit graph, int unsigned lifting, int unsigned kprime_bits,
                    int unsigned filler_bits, int unsigned ncb_bits, int unsigned rv_index,
                    int unsigned qm_bits, int unsigned e_bits);
    bg      = graph;
    zc      = lifting;
    ils     = lift_set(lifting);
    kprime  = kprime_bits;
    filler  = filler_bits;
    k       = kprime_bits + filler_bits;
    n       = bg_n(graph, lifting);
    ncb     = ncb_bits;
    rv      = rv_index;
    k0      = k0_of(graph, rv_index, ncb_bits, lifting);
    qm      = qm_bits;
    e       = e_bits;
    slot.zc = lifting;
  endfunction

  function void from_desc(mnc_desc_t desc, int unsigned index);
    int unsigned e_blk;
    e_blk = (index < int'(desc.e1_first)) ? int'(desc.e0) : int'(desc.e1);
    set(desc.bg, int'(desc.zc), int'(desc.kprime), int'(desc.filler), int'(desc.ncb), int'(desc.rv),
        int'(desc.qm), e_blk);
    cb           = index;
    num_cb       = int'(desc.num_cb);
    max_iter     = int'(desc.max_iter);
    early_term   = desc.early_term;
    harq_combine = desc.harq_combine;
    crc16        = desc.crc16;
  endfunction

  function int unsigned cols();
    return bg_cols(bg);
  endfunction

  function int unsigned info_cols();
    return bg_info_cols(bg);
  endfunction

  // circular-buffer position k is a filler
  function bit is_filler(int unsigned pos);
    return (pos + 2 * zc >= kprime) && (pos + 2 * zc < k);
  endfunction

  // check applied to the block alone
  function mnc_model_crc_e crc_kind();
    if (num_cb > 1) return CrcKind24B;
    return crc16 ? CrcKind16 : CrcKind24A;
  endfunction

endclass
