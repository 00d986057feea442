module mnc_ratrec_buf
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type entry_t = logic,
  localparam int unsigned ChW = Cfg.ChWidth,
  localparam int unsigned ChunkLanes = 32,
  localparam int unsigned HalfLanes = Cfg.ZMax / 2,
  localparam int unsigned HalfBanks = (HalfLanes + ChunkLanes - 1) / ChunkLanes,
  localparam int unsigned NumBanks = 2 * HalfBanks,
  localparam int unsigned BankWidth = $clog2(NumBanks),
  localparam int unsigned GranBits = ChunkLanes * ChW,
  localparam int unsigned CheckBits = secded_check_width(GranBits),
  localparam int unsigned WordBits = GranBits + CheckBits,
  localparam int unsigned Depth = NumColsMax - 2,
  localparam int unsigned AddrW = $clog2(Depth),
  localparam int unsigned MacroWords = 64,
  localparam int unsigned ChBits = Cfg.ZMax * ChW
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               slot_i,
  input  logic                                               dual_i,
  input  logic                                               half_i,
  input  logic                                               bg_i,
  input  logic     [   ZcWidth-1:0]                          zc_i,
  input  logic     [  NcbWidth-1:0]                          fill_start_i,
  input  logic     [  NcbWidth-1:0]                          fill_end_i,
  input  logic                                               clear_start_i,
  output logic                                               clear_busy_o,
  input  logic                                               rmw_valid_i,
  output logic                                               rmw_ready_o,
  input  entry_t                                             rmw_i,
  input  logic                                               rmw_par_i,
  output logic                                               rmw_busy_o,
  input  logic                                               load_job_i,
  input  logic     [           1:0]                          slot_job_i,
  output logic                                               load_uncorrectable_o,
  output logic                                               load_perr_o,
  input  logic                                               ch_rd_en_i,
  input  logic                                               ch_rd_slot_i,
  input  logic     [  ColWidth-1:0]                          ch_rd_col_i,
  output logic     [    ChBits-1:0]                          ch_rd_data_o,
  output logic                                               ch_rd_err_o,
  input  logic                                               wb_rd_valid_i,
  output logic                                               wb_rd_ready_o,
  input  logic                                               wb_rd_slot_i,
  input  logic                                               wb_rd_job_i,
  input  logic     [  ColWidth-1:0]                          wb_rd_col_i,
  input  logic     [ BankWidth-1:0]                          wb_rd_bank_i,
  output logic     [ChunkLanes-1:0][ChW-1:0]                 wb_rd_data_o,
  output logic                                               wb_rd_uncorrectable_o,
  output mnc_err_t                                           err_o,
  output logic     [           1:0][    1:0][NumColsMax-1:0] ch_active_o
);

  typedef logic [ChunkLanes-1:0][ChW-1:0] gran_t;

  // bank ports
  logic [         1:0][NumBanks-1:0]               wr_en;
  logic [   AddrW-1:0]                             wr_addr;
  logic [NumBanks-1:0][WordBits-1:0]               wr_word;
  logic [         1:0][NumBanks-1:0]               rd_en;
  logic [         1:0][NumBanks-1:0][   AddrW-1:0] rd_addr;
  logic [         1:0][NumBanks-1:0][WordBits-1:0] rd_word;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      mnc_ram_1r1w #(
        .Width       (WordBits),
        .Depth       (Depth),
        .MaskWidth   (1),
        .MacroReadAll(1'b1)
      ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en[s][b]),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_word[b]),
        .wr_mask_i(1'b1),
        .rd_en_i  (rd_en[s][b]),
        .rd_addr_i(rd_addr[s][b]),
        .rd_data_o(rd_word[s][b])
      );
    end
  end

  // lanes of each bank in the block's numbering, -1 for padding
  function automatic int lane_full(int unsigned b, int unsigned o);
    int unsigned in_half;
    in_half = (b % HalfBanks) * ChunkLanes + o;
    if (in_half >= HalfLanes) return -1;
    return (b < HalfBanks) ? int'(in_half) : int'(HalfLanes + in_half);
  endfunction

  function automatic int lane_dual(int unsigned b, int unsigned o);
    int unsigned in_half;
    in_half = (b % HalfBanks) * ChunkLanes + o;
    if (in_half >= HalfLanes) return -1;
    return int'(in_half);
  endfunction

  logic [NumBanks-1:0] bank_mask;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_mask[b] = !dual_i || ((b >= HalfBanks) == half_i);
    end
  end

  // clear with fillers set, counter and filler bounds triplicated
  typedef struct packed {
    logic                       busy;
    logic [AddrW-1:0]           addr;
    logic signed [NcbWidth+1:0] lo;
    logic signed [NcbWidth+1:0] hi;
  } clear_t;

  clear_t                                     clr_q;
  clear_t                                     clr_d;
  logic                                       clr_mismatch;
  logic                                       clr_busy_q;
  logic        [   AddrW-1:0]                 clr_addr_q;
  logic signed [NcbWidth+1:0]                 fill_lo;
  logic signed [NcbWidth+1:0]                 fill_hi;
  logic        [   AddrW-1:0]                 clr_last;
  logic        [NumBanks-1:0][ChunkLanes-1:0] fill_lane;
  gran_t       [NumBanks-1:0]                 clr_gran;

  assign clr_last = bg_i ? AddrW'(ColsBg2 - 3) : AddrW'(ColsBg1 - 3);
  assign fill_lo  = clr_q.lo;
  assign fill_hi  = clr_q.hi;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned o = 0; o < ChunkLanes; o++) begin
        int lane;
        lane = dual_i ? lane_dual(b, o) : lane_full(b, o);
        fill_lane[b][o] = lane >= 0 && lane < int'(zc_i) && lane >= int'(fill_lo) &&
                          lane < int'(fill_hi);
        clr_gran[b][o] = fill_lane[b][o] ? ChW'((1 << (ChW - 1)) - 1) : '0;
      end
    end
  end

  // the filler bounds are held relative to the column being cleared and step down by Zc, so the
  // lane masks need no subtraction
  always_comb begin
    clr_d = clr_q;
    if (clear_start_i) begin
      clr_d = '{busy: 1'b1, addr: '0, lo: $signed({2'b00, fill_start_i}),
                hi: $signed({2'b00, fill_end_i})};
    end else if (clr_busy_q) begin
      clr_d.addr = clr_addr_q + 1'b1;
      clr_d.lo   = clr_q.lo - $signed({{(NcbWidth + 2 - ZcWidth) {1'b0}}, zc_i});
      clr_d.hi   = clr_q.hi - $signed({{(NcbWidth + 2 - ZcWidth) {1'b0}}, zc_i});
      clr_d.busy = clr_addr_q != clr_last;
    end
  end

  mnc_tmr_reg #(
    .T(clear_t)
  ) u_clear (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (clr_d),
    .q_o       (clr_q),
    .mismatch_o(clr_mismatch)
  );

  assign clr_busy_q = clr_q.busy;
  assign clr_addr_q = clr_q.addr;

  assign clear_busy_o = clr_busy_q;

  // read, add and write pipeline
  logic                            grant;
  logic                            r_valid_q;
  logic  [ BankWidth-1:0]          r_bank_q;
  logic  [     AddrW-1:0]          r_addr_q;
  logic  [ChunkLanes-1:0]          r_mask_q;
  logic  [ChunkLanes-1:0][  ChW:0] r_vals_q;
  logic                            r_from_last_q;
  logic                            r_par_q;
  logic                            w_par_q;
  logic                            w_valid_q;
  logic  [ BankWidth-1:0]          w_bank_q;
  logic  [     AddrW-1:0]          w_addr_q;
  gran_t                           r_base;
  gran_t                           w_base_q;
  logic  [ChunkLanes-1:0]          w_mask_q;
  logic  [ChunkLanes-1:0][  ChW:0] w_vals_q;
  gran_t                           w_gran;
  gran_t                           w_gran_copy;
  gran_t                           last_gran_q;
  logic  [ChunkLanes-1:0]          r_base_par;
  logic  [ChunkLanes-1:0]          w_base_par_q;
  logic  [ChunkLanes-1:0]          last_par_q;
  logic  [     AddrW-1:0]          g_addr;
  logic                            g_hits_write;

  // The decoder's live request drives the bank ports of its slot. Its valid and slot follow it
  // through the word register and the correction, triplicated.
  typedef struct packed {
    logic sel_valid;
    logic sel_slot;
    logic dec_valid;
    logic dec_slot;
  } ch_req_t;

  ch_req_t       ch_req_q;
  ch_req_t       ch_req_d;
  logic          ch_req_mismatch;
  logic    [1:0] ch_hit;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      ch_hit[s] = ch_rd_en_i && ch_rd_slot_i == s[0];
    end
  end

  always_comb begin
    ch_req_d.sel_valid = ch_rd_en_i;
    ch_req_d.sel_slot  = ch_rd_slot_i;
    ch_req_d.dec_valid = ch_req_q.sel_valid;
    ch_req_d.dec_slot  = ch_req_q.sel_slot;
  end

  mnc_tmr_reg #(
    .T(ch_req_t)
  ) u_ch_req (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ch_req_d),
    .q_o       (ch_req_q),
    .mismatch_o(ch_req_mismatch)
  );

  // Write-back reads yield to the decoder, and a chunk write yields to both. The decoder's part
  // comes last in each ready, because its request arrives late in the cycle. A chunk write and a
  // write-back read meet on one bank only when they work on the same half of one slot.
  logic wb_grant;
  logic wb_on_rmw_bank;
  logic rmw_free;
  logic g_wraps_write;

  assign wb_rd_ready_o  = !ch_hit[wb_rd_slot_i];
  assign wb_grant       = wb_rd_valid_i && wb_rd_ready_o;
  assign wb_on_rmw_bank = wb_rd_valid_i && wb_rd_slot_i == slot_i && wb_rd_bank_i == rmw_i.bank;
  assign rmw_free       = !clr_busy_q && !wb_on_rmw_bank && !g_wraps_write;
  assign rmw_ready_o    = rmw_free && !ch_hit[slot_i];
  assign grant          = rmw_valid_i && rmw_ready_o;
  assign g_addr         = AddrW'(rmw_i.col - ColWidth'(2));

  logic unused_key;
  assign unused_key   = ^rmw_i.key;
  assign g_hits_write = w_valid_q && w_bank_q == rmw_i.bank && w_addr_q == g_addr;

  // The RAMs read their macros on every read, and the macros have no collision handling. A chunk
  // read of a word past the macros therefore waits while the write stage writes the macro word
  // it wraps onto.
  assign g_wraps_write = w_valid_q && w_bank_q == rmw_i.bank && g_addr >= AddrW'(MacroWords) &&
                         w_addr_q == g_addr - AddrW'(MacroWords);

  // stage valid flags and the forwarding select, triplicated
  typedef struct packed {
    logic r_valid;
    logic w_valid;
    logic r_from_last;
  } stage_t;

  stage_t stage_q;
  stage_t stage_d;
  logic   stage_mismatch;
  logic   activity_mismatch;

  always_comb begin
    stage_d.r_valid     = grant;
    stage_d.w_valid     = r_valid_q;
    stage_d.r_from_last = grant ? g_hits_write : stage_q.r_from_last;
  end

  mnc_tmr_reg #(
    .T(stage_t)
  ) u_stage (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (stage_d),
    .q_o       (stage_q),
    .mismatch_o(stage_mismatch)
  );

  assign r_valid_q     = stage_q.r_valid;
  assign w_valid_q     = stage_q.w_valid;
  assign r_from_last_q = stage_q.r_from_last;

  // the corrected word and the forwarded sum carry a parity bit per lane to the write stage
  always_ff @(posedge clk_i) begin
    if (grant) begin
      r_bank_q <= rmw_i.bank;
      r_addr_q <= g_addr;
      r_mask_q <= rmw_i.mask;
      r_vals_q <= rmw_i.data;
      r_par_q  <= rmw_par_i;
    end
    if (r_valid_q) begin
      w_bank_q     <= r_bank_q;
      w_addr_q     <= r_addr_q;
      w_par_q      <= r_par_q;
      w_base_q     <= r_base;
      w_base_par_q <= r_base_par;
      w_mask_q     <= r_mask_q;
      w_vals_q     <= r_vals_q;
    end
    if (w_valid_q) begin
      last_gran_q <= w_gran;
      last_par_q  <= lane_parity(w_gran);
    end
  end

  // newest write first, then the write the read skipped, then the bank
  function automatic logic [ChunkLanes-1:0] lane_parity(gran_t gran);
    logic [ChunkLanes-1:0] parity;
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      parity[a] = ^gran[a];
    end
    return parity;
  endfunction

  logic  [WordBits-1:0] r_word;
  gran_t                r_ram_gran;
  logic                 r_corrected;
  logic                 r_uncorrectable;
  logic                 r_hits_write;

  localparam int unsigned BankCountWidth = BankWidth + 1;

  assign r_word = ({1'b0, r_bank_q} < BankCountWidth'(NumBanks)) ? rd_word[slot_i][r_bank_q] : '0;

  mnc_secded_dec #(
    .DataWidth(GranBits)
  ) u_load_dec (
    .data_i         (r_word[GranBits-1:0]),
    .check_i        (r_word[WordBits-1:GranBits]),
    .data_o         (r_ram_gran),
    .corrected_o    (r_corrected),
    .uncorrectable_o(r_uncorrectable)
  );

  assign r_hits_write = w_valid_q && w_bank_q == r_bank_q && w_addr_q == r_addr_q;

  always_comb begin
    if (r_hits_write) begin
      r_base     = w_gran;
      r_base_par = lane_parity(w_gran);
    end else if (r_from_last_q) begin
      r_base     = last_gran_q;
      r_base_par = last_par_q;
    end else begin
      r_base     = r_ram_gran;
      r_base_par = lane_parity(r_ram_gran);
    end
  end

  // The add waits for the write stage, to keep it off the bank read path. It is built twice and
  // compared, because its sum gets fresh check bits.
  for (genvar k = 0; k < 2; k++) begin : g_add
    gran_t sum;

    mnc_ratrec_add #(
      .ChW       (ChW),
      .ChunkLanes(ChunkLanes)
    ) u_add (
      .base_i(w_base_q),
      .vals_i(w_vals_q),
      .mask_i(w_mask_q),
      .sum_o (sum)
    );

    if (k == 0) begin : g_main
      assign w_gran = sum;
    end else begin : g_copy
      assign w_gran_copy = sum;
    end
  end

  logic load_corrected;

  assign load_corrected       = r_valid_q && !r_hits_write && !r_from_last_q && r_corrected;
  assign load_uncorrectable_o = r_valid_q && !r_hits_write && !r_from_last_q && r_uncorrectable;
  assign rmw_busy_o           = r_valid_q || w_valid_q;

  // the write address, bank and mask carry the parity that the chunk got in its engine
  logic header_bad;

  logic [ChunkLanes-1:0] lane_bad;

  for (genvar a = 0; a < ChunkLanes; a++) begin : g_lane_check
    assign lane_bad[a] = r_mask_q[a] && ^r_vals_q[a];
  end

  logic [ChunkLanes-1:0] w_lane_bad;

  for (genvar a = 0; a < ChunkLanes; a++) begin : g_w_lane_check
    assign w_lane_bad[a] = w_mask_q[a] && ^w_vals_q[a];
  end

  assign header_bad = (r_valid_q && (^{r_addr_q, r_bank_q, r_mask_q}) != r_par_q) ||
                      (r_valid_q && |lane_bad) ||
                      (w_valid_q && (^{w_addr_q, w_bank_q, w_mask_q}) != w_par_q) ||
                      (w_valid_q && |w_lane_bad) ||
                      (w_valid_q && lane_parity(w_base_q) != w_base_par_q) ||
                      (w_valid_q && w_gran != w_gran_copy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_perr_o <= 1'b0;
    end else begin
      load_perr_o <= header_bad;
    end
  end

  // write port
  logic [ NumBanks-1:0][CheckBits-1:0] clr_check;
  logic [CheckBits-1:0]                w_check;

  for (genvar b = 0; b < NumBanks; b++) begin : g_clr_enc
    mnc_secded_enc #(
      .DataWidth(GranBits)
    ) u_enc (
      .data_i (clr_gran[b]),
      .check_o(clr_check[b])
    );
  end

  mnc_secded_enc #(
    .DataWidth(GranBits)
  ) u_load_enc (
    .data_i (w_gran),
    .check_o(w_check)
  );

  always_comb begin
    wr_en   = '0;
    wr_addr = clr_busy_q ? clr_addr_q : w_addr_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      wr_word[b] = clr_busy_q ? {clr_check[b], clr_gran[b]} : {w_check, w_gran};
      wr_en[slot_i][b] = clr_busy_q ? bank_mask[b] : (w_valid_q && w_bank_q == BankWidth'(b));
    end
  end

  // Read ports, the decoder first, then write-back, then chunk writes. Each bank's choice between
  // the other two and the decoder's slot and column is made without the decoder's enable, which
  // arrives late and only switches the last gate of each bank's enable and address.
  logic [AddrW-1:0]                          ch_addr;
  logic [      1:0]                          ch_slot;
  logic [      1:0][NumBanks-1:0]            other_en;
  logic [      1:0][NumBanks-1:0][AddrW-1:0] other_addr;
  logic [      1:0][NumBanks-1:0]            slot_en;
  logic [      1:0][NumBanks-1:0][AddrW-1:0] slot_addr;

  assign ch_addr = AddrW'(ch_rd_col_i - ColWidth'(2));

  always_comb begin
    other_en   = '0;
    other_addr = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (wb_rd_valid_i && wb_rd_slot_i == s[0] && wb_rd_bank_i == BankWidth'(b)) begin
          other_en[s][b]   = 1'b1;
          other_addr[s][b] = AddrW'(wb_rd_col_i - ColWidth'(2));
        end else if (slot_i == s[0]) begin
          other_en[s][b] = rmw_valid_i && rmw_free && rmw_i.bank == BankWidth'(b) && !g_hits_write;
          other_addr[s][b] = g_addr;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      ch_slot[s] = ch_rd_slot_i == s[0];
      for (int unsigned b = 0; b < NumBanks; b++) begin
        slot_en[s][b]   = ch_slot[s] || other_en[s][b];
        slot_addr[s][b] = ch_slot[s] ? ch_addr : other_addr[s][b];
        rd_en[s][b]     = ch_rd_en_i ? slot_en[s][b] : other_en[s][b];
        rd_addr[s][b]   = ch_rd_en_i ? slot_addr[s][b] : other_addr[s][b];
      end
    end
  end

  // write-back read, corrected one cycle after the grant
  logic                 wb_valid_q;
  logic                 wb_slot_q;
  logic                 wb_job_q;
  logic [BankWidth-1:0] wb_bank_q;
  logic [ WordBits-1:0] wb_word;
  logic                 wb_corrected;
  logic                 wb_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_slot_q  <= 1'b0;
      wb_job_q   <= 1'b0;
      wb_bank_q  <= '0;
    end else begin
      wb_valid_q <= wb_grant;
      if (wb_grant) begin
        wb_slot_q <= wb_rd_slot_i;
        wb_job_q  <= wb_rd_job_i;
        wb_bank_q <= wb_rd_bank_i;
      end
    end
  end

  assign wb_word = ({1'b0, wb_bank_q} < BankCountWidth'(NumBanks)) ?
                   rd_word[wb_slot_q][wb_bank_q] : '0;

  mnc_secded_dec #(
    .DataWidth(GranBits)
  ) u_wb_dec (
    .data_i         (wb_word[GranBits-1:0]),
    .check_i        (wb_word[WordBits-1:GranBits]),
    .data_o         (wb_rd_data_o),
    .corrected_o    (wb_corrected),
    .uncorrectable_o(wb_uncorrectable)
  );

  assign wb_rd_uncorrectable_o = wb_valid_q && wb_uncorrectable;

  // decoder read words and their correction
  logic                               sel_valid_q;
  logic                               sel_slot_q;
  logic                               dec_valid_q;
  logic                               dec_slot_q;
  logic                               out_valid_q;
  logic                               out_slot_q;
  logic  [NumBanks-1:0]               out_corrected_q;
  logic  [NumBanks-1:0]               out_uncorrectable_q;
  logic  [NumBanks-1:0][WordBits-1:0] dec_word_q;
  gran_t [NumBanks-1:0]               dec_gran;
  logic  [NumBanks-1:0]               dec_corrected;
  logic  [NumBanks-1:0]               dec_uncorrectable;

  assign sel_valid_q = ch_req_q.sel_valid;
  assign sel_slot_q  = ch_req_q.sel_slot;
  assign dec_valid_q = ch_req_q.dec_valid;
  assign dec_slot_q  = ch_req_q.dec_slot;

  // The words are held with their check bits, so an upset of this register is corrected like
  // one of the RAM.
  always_ff @(posedge clk_i) begin
    if (sel_valid_q) begin
      dec_word_q <= rd_word[sel_slot_q];
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_dec
    mnc_secded_dec #(
      .DataWidth(GranBits)
    ) u_dec (
      .data_i         (dec_word_q[b][GranBits-1:0]),
      .check_i        (dec_word_q[b][WordBits-1:GranBits]),
      .data_o         (dec_gran[b]),
      .corrected_o    (dec_corrected[b]),
      .uncorrectable_o(dec_uncorrectable[b])
    );
  end

  always_comb begin
    ch_rd_data_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned o = 0; o < ChunkLanes; o++) begin
        int lane;
        lane = lane_full(b, o);
        if (lane >= 0) begin
          ch_rd_data_o[lane*ChW+:ChW] = dec_gran[b][o];
        end
      end
    end
  end

  assign ch_rd_err_o = dec_valid_q && |dec_uncorrectable;

  // The flags of the decoder's read are registered per bank before they become an event, and
  // counted in the next cycle to keep the count off the correction path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q         <= 1'b0;
      out_slot_q          <= 1'b0;
      out_corrected_q     <= '0;
      out_uncorrectable_q <= '0;
    end else begin
      out_valid_q         <= dec_valid_q;
      out_slot_q          <= dec_slot_q;
      out_corrected_q     <= dec_valid_q ? dec_corrected : '0;
      out_uncorrectable_q <= dec_valid_q ? dec_uncorrectable : '0;
    end
  end

  // memory error events, the decoder's first
  mnc_err_t dec_err;
  mnc_err_t load_err;
  mnc_err_t wb_err;

  always_comb begin
    dec_err                = '0;
    dec_err.valid          = out_valid_q && (|out_corrected_q || |out_uncorrectable_q);
    dec_err.job            = slot_job_i[out_slot_q];
    dec_err.corrected      = |out_corrected_q;
    dec_err.uncorrectable  = |out_uncorrectable_q;
    dec_err.kind           = |out_uncorrectable_q ? FaultEccUncorr : FaultNone;
    load_err               = '0;
    load_err.valid         = load_corrected || load_uncorrectable_o;
    load_err.job           = load_job_i;
    load_err.corrected     = load_corrected;
    load_err.uncorrectable = load_uncorrectable_o;
    load_err.kind          = load_uncorrectable_o ? FaultEccUncorr : FaultNone;
    wb_err                 = '0;
    wb_err.valid           = wb_valid_q && (wb_corrected || wb_uncorrectable);
    wb_err.job             = wb_valid_q ? wb_job_q : '0;
    wb_err.corrected       = wb_valid_q && wb_corrected && !wb_uncorrectable;
    wb_err.uncorrectable   = wb_valid_q && wb_uncorrectable;
    wb_err.kind            = (wb_valid_q && wb_uncorrectable) ? FaultEccUncorr : FaultNone;
  end

  // Chunk-write and write-back events wait in one triplicated register each behind the
  // decoder's. Every word of the cycle is counted for its own job, and the event sent takes up to
  // four of each kind for its job. The rest waits in the owed counts and goes out with the job's
  // next events, or alone when the port is free. Masked upsets of this unit's triplicated
  // registers count as corrected.
  localparam int unsigned OwedWidth = 5;
  localparam int unsigned TotalWidth = OwedWidth + 2;
  localparam int unsigned EventMax = 1 << ErrCountWidth;

  typedef struct packed {
    logic [1:0][OwedWidth-1:0] corrected;
    logic [1:0][OwedWidth-1:0] uncorrectable;
  } owed_t;

  mnc_err_t [1:0] fresh_err;
  mnc_err_t       load_err_q;
  mnc_err_t       wb_err_q;
  mnc_err_t [1:0] held_err_q;
  mnc_err_t [1:0] held_err_d;
  mnc_err_t [1:0] next_err;
  mnc_err_t       send_err;
  logic     [1:0] sent_err;
  logic     [1:0] lost_err;
  logic           held_mismatch;
  logic           owed_mismatch;
  logic           tmr_event;
  owed_t          owed_q;
  owed_t          owed_d;

  // The chunk-write and write-back events come straight from a RAM read, so they are
  // registered, held twice, before they meet the others.
  mnc_err_reg u_load_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (load_err),
    .q_o   (load_err_q)
  );

  mnc_err_reg u_wb_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (wb_err),
    .q_o   (wb_err_q)
  );

  assign fresh_err = {wb_err_q, load_err_q};
  assign tmr_event = clr_mismatch || stage_mismatch || activity_mismatch || held_mismatch ||
                     ch_req_mismatch || owed_mismatch;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      next_err[e] = held_err_q[e].valid ? held_err_q[e] : fresh_err[e];
    end
    sent_err[0] = !dec_err.valid && next_err[0].valid;
    sent_err[1] = !dec_err.valid && !next_err[0].valid && next_err[1].valid;
    for (int unsigned e = 0; e < 2; e++) begin
      held_err_d[e] = held_err_q[e];
      lost_err[e]   = 1'b0;
      if (sent_err[e]) begin
        held_err_d[e] = held_err_q[e].valid ? fresh_err[e] : '0;
      end else if (!held_err_q[e].valid) begin
        held_err_d[e] = fresh_err[e];
      end else begin
        lost_err[e] = fresh_err[e].valid;
      end
    end
  end

  mnc_tmr_reg #(
    .T(mnc_err_t [1:0])
  ) u_held_err (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (held_err_d),
    .q_o       (held_err_q),
    .mismatch_o(held_mismatch)
  );

  // event job and kind
  always_comb begin
    if (dec_err.valid) begin
      send_err = dec_err;
    end else if (next_err[0].valid) begin
      send_err = next_err[0];
    end else if (next_err[1].valid) begin
      send_err = next_err[1];
    end else begin
      send_err = '0;
      if (tmr_event) begin
        send_err.valid = 1'b1;
        send_err.job   = load_job_i;
        send_err.kind  = FaultTmr;
      end else if (owed_q != '0) begin
        send_err.valid = 1'b1;
        send_err.job   = owed_q.corrected[0] == '0 && owed_q.uncorrectable[0] == '0;
      end
    end
  end

  // Counts of the cycle by job. The bank flags are added by a tree and the single events by
  // their own small sum, and each total adds these two to the owed count, because a rippled
  // count of every flag in turn does not fit the cycle.
  localparam int unsigned TreeLevels = $clog2(NumBanks);
  localparam int unsigned TreeBits = 1 << TreeLevels;

  function automatic logic [TotalWidth-1:0] count_ones(logic [NumBanks-1:0] flags);
    logic [TreeBits-1:0][TotalWidth-1:0] part;
    for (int unsigned k = 0; k < TreeBits; k++) begin
      part[k] = (k < NumBanks) ? TotalWidth'(flags[k]) : '0;
    end
    for (int unsigned level = 0; level < TreeLevels; level++) begin
      for (int unsigned k = 0; k < TreeBits; k += 2 << level) begin
        part[k] = part[k] + part[k+(1<<level)];
      end
    end
    return part[0];
  endfunction

  logic [1:0][TotalWidth-1:0] corr_total;
  logic [1:0][TotalWidth-1:0] uncorr_total;
  logic      [TotalWidth-1:0] corr_take;
  logic      [TotalWidth-1:0] uncorr_take;
  logic      [TotalWidth-1:0] bank_corr;
  logic      [TotalWidth-1:0] bank_uncorr;
  mnc_err_t                   send_counted;

  assign bank_corr   = count_ones(out_corrected_q);
  assign bank_uncorr = count_ones(out_uncorrectable_q);

  // The job tests stay in if statements, so that an unknown job in simulation drops its count
  // as before instead of making the owed counts unknown for good.
  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      logic [2:0]            event_corr;
      logic [2:0]            event_uncorr;
      logic [TotalWidth-1:0] read_corr;
      logic [TotalWidth-1:0] read_uncorr;
      event_corr   = '0;
      event_uncorr = '0;
      read_corr    = '0;
      read_uncorr  = '0;
      if (tmr_event && load_job_i == j[0]) begin
        event_corr = 3'd1;
      end
      for (int unsigned e = 0; e < 2; e++) begin
        if (sent_err[e] && next_err[e].job == j[0]) begin
          event_corr   += 3'(next_err[e].corrected);
          event_uncorr += 3'(next_err[e].uncorrectable);
        end
        if (lost_err[e] && fresh_err[e].job == j[0]) begin
          event_corr   += 3'(fresh_err[e].corrected);
          event_uncorr += 3'(fresh_err[e].uncorrectable);
        end
      end
      if (dec_err.job == j[0]) begin
        read_corr   = bank_corr;
        read_uncorr = bank_uncorr;
      end
      corr_total[j]   = TotalWidth'(owed_q.corrected[j]) + TotalWidth'(event_corr) + read_corr;
      uncorr_total[j] = TotalWidth'(owed_q.uncorrectable[j]) + TotalWidth'(event_uncorr) +
                        read_uncorr;
    end

    corr_take   = '0;
    uncorr_take = '0;
    if (send_err.valid) begin
      corr_take   = (corr_total[send_err.job] > TotalWidth'(EventMax)) ? TotalWidth'(EventMax) :
                                                                          corr_total[send_err.job];
      uncorr_take = (uncorr_total[send_err.job] > TotalWidth'(EventMax)) ?
                    TotalWidth'(EventMax) : uncorr_total[send_err.job];
    end

    send_counted                    = send_err;
    send_counted.corrected          = corr_take != '0;
    send_counted.uncorrectable      = uncorr_take != '0;
    send_counted.more_corrected     = (corr_take != '0) ? ErrCountWidth'(corr_take - 1'b1) : '0;
    send_counted.more_uncorrectable = (uncorr_take != '0) ? ErrCountWidth'(uncorr_take - 1'b1) :
                                                            '0;
    if (uncorr_take != '0) begin
      send_counted.kind = FaultEccUncorr;
    end

    for (int unsigned j = 0; j < 2; j++) begin
      logic [TotalWidth-1:0] corr_left;
      logic [TotalWidth-1:0] uncorr_left;
      corr_left   = corr_total[j];
      uncorr_left = uncorr_total[j];
      if (send_err.valid && send_err.job == j[0]) begin
        corr_left   = (corr_total[j] > TotalWidth'(EventMax)) ?
                      corr_total[j] - TotalWidth'(EventMax) : '0;
        uncorr_left = (uncorr_total[j] > TotalWidth'(EventMax)) ?
                      uncorr_total[j] - TotalWidth'(EventMax) : '0;
      end
      owed_d.corrected[j]     = (corr_left >= TotalWidth'(1 << OwedWidth)) ? '1 :
                                                                              OwedWidth'(corr_left);
      owed_d.uncorrectable[j] = (uncorr_left >= TotalWidth'(1 << OwedWidth)) ? '1 :
                                                                              OwedWidth'(uncorr_left);
    end
  end

  mnc_tmr_reg #(
    .T(owed_t)
  ) u_owed (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (owed_d),
    .q_o       (owed_q),
    .mismatch_o(owed_mismatch)
  );

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (send_counted),
    .q_o   (err_o)
  );

  // column activity, one flag per bank word, triplicated
  typedef struct packed {
    logic [1:0][Depth-1:0][NumBanks-1:0] nonzero;
    logic [1:0]                          slot_dual;
  } activity_t;

  activity_t                           activity_q;
  activity_t                           activity_d;
  logic [1:0][Depth-1:0][NumBanks-1:0] nonzero_q;
  logic [1:0]                          slot_dual_q;

  always_comb begin
    activity_d = activity_q;
    if (clear_start_i) begin
      activity_d.slot_dual[slot_i] = dual_i;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (clr_busy_q && bank_mask[b]) begin
        activity_d.nonzero[slot_i][clr_addr_q][b] = |fill_lane[b];
      end else if (!clr_busy_q && w_valid_q && w_bank_q == BankWidth'(b)) begin
        activity_d.nonzero[slot_i][w_addr_q][b] = |w_gran;
      end
    end
  end

  mnc_tmr_reg #(
    .T(activity_t)
  ) u_activity (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (activity_d),
    .q_o       (activity_q),
    .mismatch_o(activity_mismatch)
  );

  assign nonzero_q   = activity_q.nonzero;
  assign slot_dual_q = activity_q.slot_dual;

  always_comb begin
    ch_active_o = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned a = 0; a < Depth; a++) begin
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (!slot_dual_q[s] || ((b >= HalfBanks) == (h == 1))) begin
              ch_active_o[s][h][a+2] = ch_active_o[s][h][a+2] | nonzero_q[s][a][b];
            end
          end
        end
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_rd_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ch_rd_en_i |-> ch_rd_col_i >= ColWidth'(2) && ch_rd_col_i < ColWidth'(NumColsMax));
  a_grant_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant |-> rmw_i.col >= ColWidth'(2) && rmw_i.col < ColWidth'(NumColsMax));
  a_no_clear_overlap: assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_start_i |-> !clr_busy_q && !rmw_busy_o);
  a_write_slot_owned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    |wr_en[slot_i] |-> !ch_hit[slot_i]);
  a_ch_banks_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ch_rd_en_i |-> &rd_en[ch_rd_slot_i] && rd_addr[ch_rd_slot_i] == {NumBanks{ch_addr}});
  a_wb_yields: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_grant |-> !ch_hit[wb_rd_slot_i]);
  a_rmw_yields: assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant |-> !ch_hit[slot_i] && !(wb_grant && wb_rd_slot_i == slot_i &&
                                    wb_rd_bank_i == rmw_i.bank));
  a_wb_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_grant |-> wb_rd_col_i >= ColWidth'(2) && wb_rd_col_i < ColWidth'(NumColsMax) &&
                 {1'b0, wb_rd_bank_i} < BankCountWidth'(NumBanks));
  a_wb_not_written: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_grant && wb_rd_slot_i == slot_i |-> !wr_en[slot_i][wb_rd_bank_i]);
  for (genvar s = 0; s < 2; s++) begin : g_wrap_check
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      a_no_wrapped_collision: assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_en[s][b] && rd_en[s][b] && rd_addr[s][b] >= AddrW'(MacroWords) |->
        wr_addr != rd_addr[s][b] - AddrW'(MacroWords));
    end
  end
`endif
// verilog_format: on

endmodule
