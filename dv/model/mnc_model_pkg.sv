package mnc_model_pkg;

  import mnc_pkg::*;

  localparam int unsigned ModelZMax = MncCfgDefault.ZMax;
  localparam int LlrSat = 31;
  localparam int ChSat = 127;

  // decoder arithmetic as shipped, which a decoder instance can be set away from
  localparam int unsigned ModelFracBits = 1;
  localparam int unsigned ModelPWidth = 9;
  localparam int unsigned ModelMsgMagWidth = 6;
  localparam int unsigned ModelMsgOffset = 2;

  // reset values of ALPHA1 and ALPHA0, code a[d][b] at bit 4 (4 d + b)
  localparam logic [63:0] ModelAlphaReset = 64'hDEFF_DEFF_CDEE_DEFF;
  localparam int unsigned MaxDegree = 32;
  localparam int unsigned HarqAlign = 16;

  typedef byte unsigned mnc_model_mem_t[longint unsigned];
  typedef bit mnc_model_bits_t[$];
  typedef byte unsigned mnc_model_bytes_t[$];

  typedef enum int {
    CrcKind24A,
    CrcKind24B,
    CrcKind16
  } mnc_model_crc_e;

  // one base-graph edge with the shift value of every lifting set
  typedef struct packed {
    logic [ColWidth-1:0]                    col;
    logic [NumLiftSets-1:0][ShiftWidth-1:0] shift;
  } mnc_model_edge_t;

  // read classes of the sequencer
  typedef enum int {
    ReadFresh,
    ReadForward,
    ReadResidue,
    ReadStall
  } mnc_model_read_e;

  // base graph 1 is coded as bg = 0
  localparam bit ModelBg1 = 1'b0;
  localparam bit ModelBg2 = 1'b1;

  function automatic int sat(int x, int m);
    if (x > m) return m;
    if (x < -m) return -m;
    return x;
  endfunction

  function automatic bit sgn(int x);
    return x < 0;
  endfunction

  function automatic int unsigned bg_cols(bit bg);
    return (bg == ModelBg1) ? ColsBg1 : ColsBg2;
  endfunction

  function automatic int unsigned bg_info_cols(bit bg);
    return (bg == ModelBg1) ? InfoColsBg1 : InfoColsBg2;
  endfunction

  function automatic int unsigned bg_layers(bit bg);
    return (bg == ModelBg1) ? LayersBg1 : LayersBg2;
  endfunction

  // circular buffer length N
  function automatic int unsigned bg_n(bit bg, int unsigned zc);
    return (bg_cols(bg) - 2) * zc;
  endfunction

  function automatic int unsigned lift_set(int unsigned zc);
    return int'(zc_lift_set(ZcWidth'(zc)));
  endfunction

  function automatic bit lift_valid(int unsigned zc);
    return (zc <= 384) && zc_valid(ZcWidth'(zc));
  endfunction

  // starting position of bit selection
  function automatic int unsigned k0_of(bit bg, int unsigned rv, int unsigned ncb, int unsigned zc);
    int unsigned num;
    int unsigned den;
    if (bg == ModelBg1) begin
      case (rv)
        1: num = 17;
        2: num = 33;
        3: num = 56;
        default: num = 0;
      endcase
      den = 66;
    end else begin
      case (rv)
        1: num = 13;
        2: num = 25;
        3: num = 43;
        default: num = 0;
      endcase
      den = 50;
    end
    return ((num * ncb) / (den * zc)) * zc;
  endfunction

  function automatic longint unsigned harq_stride(int unsigned ncb);
    int unsigned lines;
    lines = (ncb + HarqAlign - 1) / HarqAlign;
    return 64'(lines) * 64'(HarqAlign);
  endfunction

  `include "mnc_model_layer.svh"
  `include "mnc_model_sched.svh"
  `include "mnc_model_slot.svh"
  `include "mnc_model_blk.svh"
  `include "mnc_model_ratrec.svh"
  `include "mnc_model_seq.svh"
  `include "mnc_model_dec.svh"
  `include "mnc_model_crc.svh"
  `include "mnc_model_job.svh"
  `include "mnc_model_case.svh"

endpackage
