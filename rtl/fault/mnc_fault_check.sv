module mnc_fault_check
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  // reserved fields and fields without a rule are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  mnc_desc_t desc_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic      valid_o
);

  localparam int unsigned SizeWidth = ZcWidth + 7;
  localparam mnc_addr_t AddrMask = {AddrWidthMax{1'b1}} >> (AddrWidthMax - Cfg.AddrWidth);

  // multiples of three by base-4 digit sums, because 4 = 1 mod 3
  function automatic logic multiple_of_three(logic [EWidth-1:0] value);
    logic [5:0] sum;
    logic [3:0] fold;
    sum = '0;
    for (int d = 0; d < EWidth / 2; d++) begin
      sum = sum + 6'(value[2*d+:2]);
    end
    fold = 4'(sum[1:0]) + 4'(sum[3:2]) + 4'(sum[5:4]);
    return fold == 4'd0 || fold == 4'd3 || fold == 4'd6 || fold == 4'd9;
  endfunction

  function automatic logic length_ok(logic [EWidth-1:0] e, logic [3:0] qm);
    logic multiple;
    case (qm)
      4'd1:    multiple = 1'b1;
      4'd2:    multiple = e[0] == 1'b0;
      4'd4:    multiple = e[1:0] == 2'b00;
      4'd6:    multiple = e[0] == 1'b0 && multiple_of_three(e);
      4'd8:    multiple = e[2:0] == 3'b000;
      default: multiple = 1'b0;
    endcase
    return multiple && e >= EWidth'(qm);
  endfunction

  logic      [SizeWidth-1:0] zc;
  logic      [SizeWidth-1:0] k_size;
  logic      [SizeWidth-1:0] n_size;
  logic      [SizeWidth-1:0] k_total;
  logic      [SizeWidth-1:0] ncb;
  mnc_addr_t                 out_addr;
  mnc_addr_t                 harq_addr;
  mnc_addr_t                 in_addr;
  logic                      qm_ok;
  logic                      zc_ok;
  logic                      op_ok;
  logic                      k_ok;
  logic                      kprime_ok;
  logic                      punct_ok;
  logic                      ncb_ok;
  logic                      e0_ok;
  logic                      e1_ok;
  logic                      count_ok;
  logic                      align_ok;
  logic                      range_ok;
  logic                      encode;
  logic                      harq_ok;
  logic                      tb_ok;
  logic                      multi;
  logic      [   KWidth-1:0] crc_cb;

  assign zc = SizeWidth'(desc_i.zc);
  assign k_size = (desc_i.bg == 1'b0) ? zc * SizeWidth'(InfoColsBg1) : zc * SizeWidth'(InfoColsBg2);
  assign n_size = (desc_i.bg == 1'b0) ? zc * SizeWidth'(66) : zc * SizeWidth'(50);
  assign k_total = SizeWidth'(desc_i.kprime) + SizeWidth'(desc_i.filler);
  assign ncb = SizeWidth'(desc_i.ncb);
  assign out_addr = {desc_i.out_addr_hi, desc_i.out_addr_lo};
  assign harq_addr = {desc_i.harq_addr_hi, desc_i.harq_addr_lo};
  assign in_addr = {desc_i.in_addr_hi, desc_i.in_addr_lo};

  assign encode = Cfg.HasEncoder && desc_i.op != OpDecode;
  assign zc_ok = zc_valid(desc_i.zc) && desc_i.zc <= ZcWidth'(Cfg.ZMax);
  assign op_ok = desc_i.op == OpDecode || Cfg.HasEncoder;
  assign k_ok = k_total == k_size;
  assign multi = desc_i.num_cb > CbWidth'(1);
  assign crc_cb = multi ? KWidth'(24) : '0;
  assign kprime_ok = desc_i.kprime > crc_cb;
  assign punct_ok = SizeWidth'(desc_i.kprime) >= (zc << 1);
  assign ncb_ok = ncb + (zc << 1) >= k_size && ncb <= n_size && ncb > SizeWidth'(desc_i.filler);
  assign qm_ok = desc_i.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8};
  assign e0_ok = length_ok(desc_i.e0, desc_i.qm);
  assign e1_ok = desc_i.e1_first >= desc_i.num_cb || length_ok(desc_i.e1, desc_i.qm);
  assign count_ok = desc_i.num_cb != '0 && desc_i.num_cb != CbNone
                 && (desc_i.max_iter != '0 || encode);
  assign align_ok = out_addr[3:0] == 4'd0 && (harq_addr[3:0] == 4'd0 || encode);
  assign range_ok = (out_addr & ~AddrMask) == '0 && ((harq_addr & ~AddrMask) == '0 || encode)
                 && (in_addr & ~AddrMask) == '0;

  // transport block of an encode job, A = C (K' - L_CB) - L_TB bits
  localparam int unsigned TbWidth = CbWidth + KWidth;

  logic [ KWidth-1:0] crc_tb;
  logic [ KWidth-1:0] payload;
  logic [TbWidth-1:0] tb_total;

  assign crc_tb   = desc_i.crc16 ? KWidth'(16) : KWidth'(24);
  assign payload  = desc_i.kprime - crc_cb;
  assign tb_total = TbWidth'(desc_i.num_cb) * TbWidth'(payload);
  assign harq_ok  = !desc_i.harq_combine && !desc_i.harq_store;
  assign tb_ok    = tb_total > TbWidth'(crc_tb)
                 && tb_total[2:0] == 3'd0 && !(desc_i.crc16 && multi);

  assign valid_o = zc_ok && op_ok && k_ok && kprime_ok && punct_ok && ncb_ok && qm_ok && e0_ok
                && e1_ok && count_ok && align_ok && range_ok && (!encode || (harq_ok && tb_ok));

endmodule
