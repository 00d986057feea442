package mnc_fault_pkg;

  import mnc_pkg::*;

  localparam int unsigned MaxErrSrcs = 8;
  localparam int unsigned LogLoad = 0;
  localparam int unsigned LogDec = 1;
  localparam int unsigned LogUnload = 2;
  localparam int unsigned LogWb = 3;
  localparam int unsigned LogJob = 4;
  localparam int unsigned LogErr = 5;
  localparam int unsigned NumLogSrcs = LogErr + MaxErrSrcs;
  localparam int unsigned NumJobs = 2;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumStages = 4;
  localparam int unsigned StageLoad = 0;
  localparam int unsigned StageDec = 1;
  localparam int unsigned StageUnload = 2;
  localparam int unsigned StageWb = 3;
  localparam int unsigned WdogWidth = 24;
  localparam int unsigned StatWidth = 8;
  // retries of a cycle come from the stage events, the watchdog trips and the encode sequencer
  localparam int unsigned NumRetrySrcs = 3;
  localparam int unsigned TotalWidth = 16;
  localparam int unsigned DivSteps = 6;
  localparam int unsigned StepWidth = 3;
  localparam int unsigned DivWidth = NcbWidth + DivSteps;
  localparam int unsigned SizeWidth = ZcWidth + 7;
  localparam int unsigned AgeWidth = WdogWidth + 1;
  localparam int unsigned AbortMinAge = 7;
  localparam int unsigned StrideWidth = NcbWidth + 1;

  // encode stages, each with its own log entry after the error sources
  localparam int unsigned NumEncStages = 3;
  localparam int unsigned EncTbin = 0;
  localparam int unsigned EncEnc = 1;
  localparam int unsigned EncRm = 2;

  // offsets added to addresses in one cycle, with the upper address bits selected by the carry
  localparam int unsigned OffsetWidth = EWidth + 2;
  localparam int unsigned OffsetLow = OffsetWidth / 2;

  // end of a reserved range, one bit above the address
  typedef logic [AddrWidthMax:0] range_end_t;

  typedef enum logic [2:0] {
    JobIdle,
    JobDivide,
    JobRun,
    JobAbort,
    JobPost
  } job_phase_e;

  typedef enum logic [2:0] {
    SlotFree,
    SlotLoad,
    SlotReady,
    SlotDecode,
    SlotDecoded
  } slot_phase_e;

  typedef struct packed {
    job_phase_e            phase;
    logic                  status_fixed;
    mnc_status_e           status;
    logic [QueueWidth-1:0] queue_index;
    logic [SeqWidth-1:0]   seq;
    logic [TagWidth-1:0]   tag;
    logic                  op;
    logic                  bg;
    logic                  crc16;
    logic [3:0]            qm;
    logic [IterWidth-1:0]  max_iter;
    logic [ZcWidth-1:0]    zc;
    logic [KWidth-1:0]     kprime;
    logic [KWidth-1:0]     filler;
    logic                  harq_combine;
    logic                  fence;
    logic                  harq_store;
    logic                  early_term;
    logic                  dual_allowed;
    logic [NcbWidth-1:0]   ncb;
    logic [StrideWidth-5:0] region_beats;
    logic [CbWidth-1:0]    num_cb;
    logic [CbWidth-1:0]    e1_first;
    logic [EWidth-1:0]     e0;
    logic [EWidth-1:0]     e1;
    logic [EWidth:0]       e_sum;
    mnc_addr_t             out_addr;
    logic [2:0]            ils;
    logic [NcbWidth-1:0]   k0;
    logic [StepWidth-1:0]  div_step;
    logic [DivWidth-1:0]   div_rem;
    logic [DivWidth-1:0]   div_value;
    logic [CbWidth-1:0]    next_cb;
    mnc_addr_t             next_llr;
    mnc_addr_t             next_harq;
    mnc_addr_t             harq_held;
    range_end_t            harq_end;
    logic [CbWidth-1:0]    harq_open_cb;
    logic [CbWidth-1:0]    final_count;
    logic [2:0]            emit_pending;
    logic                  out_done;
    logic [StatWidth-1:0]  unload_trips;
    logic [AgeWidth-1:0]   abort_age;
    logic                  overlap;
    logic                  dual_en;
    logic [StatWidth-1:0]  retry_limit;
    logic [WdogWidth-1:0]  wdog_limit;
  } job_t;

  // results of a job, kept apart from its sequencing
  typedef struct packed {
    logic                  tb_crc_ok;
    logic [StatWidth-1:0]  max_iter_used;
    logic [TotalWidth-1:0] total_iter;
    logic [StatWidth-1:0]  cb_crc_fail;
    logic [StatWidth-1:0]  corrected;
    logic [StatWidth-1:0]  uncorrectable;
    logic [StatWidth-1:0]  retries;
    logic [StatWidth-1:0]  unconverged;
    logic [CbWidth-1:0]    first_fail_cb;
  } job_stats_t;

  // final commit of a block
  typedef struct packed {
    logic                 valid;
    logic                 job;
    logic [CbWidth-1:0]   cb;
    logic [IterWidth-1:0] iters;
    logic                 converged;
    logic                 crc_ok;
  } block_end_t;

  typedef struct packed {
    logic                 valid;
    logic                 job;
    logic [CbWidth-1:0]   cb;
    logic [EWidth-1:0]    e;
    mnc_addr_t            llr_addr;
    mnc_addr_t            harq_addr;
    range_end_t           harq_end;
    logic                 harq_store;
    logic                 load_issued;
    logic                 loaded;
    logic                 committed;
    logic                 wb_issued;
    logic                 wb_done;
    logic                 redecoded;
    logic                 converged;
    logic [IterWidth-1:0] iters;
    logic [StatWidth-1:0] retries;
  } block_t;

  typedef struct packed {
    slot_phase_e            phase;
    logic                   dual;
    logic                   hd_buf;
    block_t [NumHalves-1:0] block;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic slot;
    logic half;
  } ref_t;

  // retries of each block in one cycle, added to its count at once
  typedef logic [NumSlots-1:0][NumHalves-1:0][1:0] retry_count_t;

  typedef struct packed {
    logic           valid;
    mnc_log_entry_t entry;
  } log_pend_t;

  typedef struct packed {
    job_t [NumJobs-1:0]                  job;
    slot_t [NumSlots-1:0]                slot;
    logic                                older_slot;
    logic [NumSlots-1:0][NumHalves-1:0]  hd_pending;
    logic [NumSlots-1:0][NumHalves-1:0]  hd_job;
    ref_t                                load_pres;
    ref_t                                wb_pres;
    ref_t                                dec_pres;
    ref_t                                unload_pres;
    ref_t                                unload_wait;
    logic                                commit_valid;
    mnc_commit_t                         commit;
    logic                                next_job;
    logic                                oldest_job;
    logic                                halted;
    logic [NumJobs-1:0]                  fault_pend;
    logic [NumSlots-1:0][NumHalves-1:0]  load_hold;
    logic [NumSlots-1:0][NumHalves-1:0]  wb_hold;
    retry_count_t                        retry_pend;
    retry_count_t                        trip_pend;
    mnc_addr_t [NumJobs-1:0]             plan_llr_second;
    mnc_addr_t [NumJobs-1:0]             plan_llr_next;
    logic [NumJobs-1:0]                  plan_valid;
    logic [NumJobs-1:0]                  plan_first_e0;
    logic [NumJobs-1:0]                  plan_second_e0;
    logic [NumJobs-1:0][OffsetLow:0]     plan_low_first;
    logic [NumJobs-1:0][OffsetLow:0]     plan_low_pair;
    logic [NumJobs-1:0]                  plan_low_valid;
  } state_t;

  // helpers
  function automatic logic [StatWidth-1:0] bump(logic [StatWidth-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic [StatWidth-1:0] saturate_count(logic [StatWidth:0] sum);
    return sum[StatWidth] ? '1 : sum[StatWidth-1:0];
  endfunction

  // the helpers below read a few fields of whole job and block contexts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EWidth-1:0] block_e(job_t job, logic [CbWidth-1:0] cb);
    return (cb < job.e1_first) ? job.e0 : job.e1;
  endfunction

  // The upper address bits come from an increment worked out beside the low sum, because a
  // ripple carry through all address bits does not fit the cycle behind the block choice.
  function automatic range_end_t add_offset(mnc_addr_t base, logic [OffsetWidth-1:0] offset);
    logic [OffsetWidth:0]                low;
    logic [AddrWidthMax-OffsetWidth:0]   high;
    low  = {1'b0, base[OffsetWidth-1:0]} + {1'b0, offset};
    high = {1'b0, base[AddrWidthMax-1:OffsetWidth]};
    return {low[OffsetWidth] ? high + 1'b1 : high, low[OffsetWidth-1:0]};
  endfunction

  // Lower half of an offset sum, with its carry, for a sum that takes two cycles
  function automatic logic [OffsetLow:0] add_low(mnc_addr_t base,
                                                 logic [OffsetWidth-1:0] offset);
    return {1'b0, base[OffsetLow-1:0]} + {1'b0, offset[OffsetLow-1:0]};
  endfunction

  // the rest of that sum in the next cycle, from the registered lower half
  function automatic range_end_t add_high(mnc_addr_t base, logic [OffsetWidth-1:0] offset,
                                          logic [OffsetLow:0] low);
    logic [OffsetWidth-OffsetLow:0]    upper;
    logic [AddrWidthMax-OffsetWidth:0] high;
    upper = {1'b0, base[OffsetWidth-1:OffsetLow]} + {1'b0, offset[OffsetWidth-1:OffsetLow]}
          + (OffsetWidth - OffsetLow + 1)'(low[OffsetLow]);
    high = {1'b0, base[AddrWidthMax-1:OffsetWidth]};
    return {
      upper[OffsetWidth-OffsetLow] ? high + 1'b1 : high,
      upper[OffsetWidth-OffsetLow-1:0],
      low[OffsetLow-1:0]
    };
  endfunction

  // Ncb rounded up to whole 16-byte beats, as an increment of the beat count
  function automatic mnc_addr_t ncb_stride(logic [NcbWidth-1:0] ncb);
    logic [StrideWidth-5:0] beats;
    beats = {1'b0, ncb[NcbWidth-1:4]} + (StrideWidth - 4)'(|ncb[3:0]);
    return mnc_addr_t'({beats, 4'b0000});
  endfunction

  // the region stride of a job, held in beats so that no rounding follows the state register
  function automatic mnc_addr_t region_stride(job_t job);
    return mnc_addr_t'({job.region_beats, 4'b0000});
  endfunction

  // length of the store range of all blocks of a job
  function automatic range_end_t store_length(logic [CbWidth-1:0] num_cb,
                                              logic [StrideWidth-5:0] region_beats);
    logic [CbWidth+StrideWidth-1:0] length;
    length = (CbWidth + StrideWidth)'(num_cb) * (CbWidth + StrideWidth)'({region_beats, 4'b0000});
    return range_end_t'(length);
  endfunction

  function automatic logic [DivWidth-1:0] k0_numerator(logic bg, logic [1:0] rv,
                                                       logic [NcbWidth-1:0] ncb);
    logic [DivWidth-1:0] n;
    n = DivWidth'(ncb);
    case ({
      bg, rv
    })
      3'b0_01: return n * DivWidth'(17);
      3'b0_10: return n * DivWidth'(33);
      3'b0_11: return n * DivWidth'(56);
      3'b1_01: return n * DivWidth'(13);
      3'b1_10: return n * DivWidth'(25);
      3'b1_11: return n * DivWidth'(43);
      default: return '0;
    endcase
  endfunction

  // divisor of the first division step, halved after every step
  function automatic logic [DivWidth-1:0] k0_divisor(logic bg, logic [ZcWidth-1:0] zc);
    logic [SizeWidth-1:0] divisor;
    divisor = bg ? SizeWidth'(zc) * SizeWidth'(50) : SizeWidth'(zc) * SizeWidth'(66);
    return DivWidth'(divisor) << (DivSteps - 1);
  endfunction

  function automatic mnc_blk_cmd_t build_cmd(job_t job, block_t blk, logic slot, logic half,
                                             logic dual, logic hd_buf);
    mnc_blk_cmd_t cmd;
    cmd.job          = blk.job;
    cmd.cb           = blk.cb;
    cmd.last_cb      = blk.cb == job.num_cb - 1'b1;
    cmd.num_cb       = job.num_cb;
    cmd.bg           = job.bg;
    cmd.zc           = job.zc;
    cmd.ils          = job.ils;
    cmd.kprime       = job.kprime;
    cmd.filler       = job.filler;
    cmd.e            = blk.e;
    cmd.ncb          = job.ncb;
    cmd.k0           = job.k0;
    cmd.qm           = job.qm;
    cmd.max_iter     = job.max_iter;
    cmd.early_term   = job.early_term;
    cmd.harq_combine = job.harq_combine;
    cmd.harq_store   = job.harq_store;
    cmd.crc16        = job.crc16;
    cmd.slot         = slot;
    cmd.half         = half;
    cmd.dual         = dual;
    cmd.hd_buf       = hd_buf;
    cmd.llr_addr     = blk.llr_addr;
    cmd.harq_addr    = blk.harq_addr;
    cmd.out_addr     = job.out_addr;
    return cmd;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // error sources in the order of the top, the crc attach stage last
  function automatic mnc_unit_e err_unit(int unsigned source);
    return (source < 7) ? mnc_unit_e'(4'(UnitDma) + 4'(source)) : UnitCrc;
  endfunction

  function automatic log_pend_t make_log(logic [TagWidth-1:0] tag, logic [CbWidth-1:0] cb,
                                         mnc_unit_e unit, mnc_fault_e kind);
    log_pend_t entry;
    entry.valid      = 1'b1;
    entry.entry.tag  = tag;
    entry.entry.cb   = cb;
    entry.entry.unit = unit;
    entry.entry.kind = kind;
    return entry;
  endfunction

  // a job keeps the settings sampled at dispatch, not the whole register state
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_t job_from_desc(mnc_desc_entry_t entry, mnc_ctrl_t ctrl);
    job_t job;
    job               = '0;
    job.queue_index   = entry.queue;
    job.seq           = entry.seq;
    job.tag           = entry.lost ? '0 : entry.desc.tag;
    job.op            = entry.desc.op;
    job.bg            = entry.desc.bg;
    job.crc16         = entry.desc.crc16;
    job.qm            = entry.desc.qm;
    job.max_iter      = entry.desc.max_iter;
    job.zc            = entry.desc.zc;
    job.kprime        = entry.desc.kprime;
    job.filler        = entry.desc.filler;
    job.harq_combine  = entry.desc.harq_combine;
    job.fence         = entry.desc.fence;
    job.harq_store    = entry.desc.harq_store;
    job.early_term    = entry.desc.early_term;
    job.dual_allowed  = entry.desc.dual_allowed;
    job.ncb           = entry.desc.ncb;
    job.num_cb        = entry.desc.num_cb;
    job.e1_first      = entry.desc.e1_first;
    job.e0            = entry.desc.e0;
    job.e1            = entry.desc.e1;
    job.e_sum         = (EWidth + 1)'(entry.desc.e0) + (EWidth + 1)'(entry.desc.e1);
    job.out_addr      = {entry.desc.out_addr_hi, entry.desc.out_addr_lo};
    job.next_llr      = {entry.desc.in_addr_hi, entry.desc.in_addr_lo};
    job.next_harq     = {entry.desc.harq_addr_hi, entry.desc.harq_addr_lo};
    job.harq_held     = job.next_harq;
    job.region_beats  = (StrideWidth - 4)'(ncb_stride(entry.desc.ncb) >> 4);
    job.ils           = zc_lift_set(entry.desc.zc);
    job.div_step      = StepWidth'(DivSteps - 1);
    job.div_rem       = k0_numerator(entry.desc.bg, entry.desc.rv, entry.desc.ncb);
    job.overlap       = ctrl.overlap;
    job.dual_en       = ctrl.dual_en;
    job.retry_limit   = ctrl.retry_limit;
    job.wdog_limit    = ctrl.wdog_limit;
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the record takes only part of the context
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mnc_record_t job_record(job_t job, job_stats_t stats);
    mnc_record_t record;
    record                 = '0;
    record.tag             = job.tag;
    record.seq             = job.seq;
    record.queue           = job.queue_index;
    record.op              = job.op;
    record.tb_crc_ok       = stats.tb_crc_ok;
    record.max_iter_used   = stats.max_iter_used;
    record.total_iter      = stats.total_iter;
    record.cb_crc_fail     = stats.cb_crc_fail;
    record.corrected       = stats.corrected;
    record.uncorrectable   = stats.uncorrectable;
    record.retries         = stats.retries;
    record.unconverged     = stats.unconverged;
    record.first_fail_cb   = stats.first_fail_cb;
    record.harq_incomplete = CbNone;
    if (job.harq_store && job.harq_open_cb != job.num_cb) begin
      record.harq_incomplete = job.harq_open_cb;
    end
    if (job.op) begin
      record.tb_crc_ok = !job.status_fixed;
    end
    if (job.status_fixed) begin
      record.status = job.status;
    end else if (stats.cb_crc_fail == '0 && stats.unconverged == '0
                 && (stats.tb_crc_ok || job.op)) begin
      record.status = StatusOk;
    end else begin
      record.status = StatusFail;
    end
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a harq read or write of the later job waits while it meets the earlier job's held store
  // range, and a write also while it meets a region that the earlier job may read again
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic harq_blocked(state_t state, logic job, mnc_addr_t addr,
                                        logic [NcbWidth-1:0] ncb, logic write);
    job_t       earlier;
    range_end_t access_end;
    range_end_t region_end;
    logic       blocked;
    earlier = state.job[!job];
    access_end = add_offset(addr, OffsetWidth'(ncb_stride(ncb)));
    blocked    = earlier.harq_store && earlier.phase inside {JobDivide, JobRun, JobAbort}
              && range_end_t'(earlier.harq_held) < access_end
              && range_end_t'(addr) < earlier.harq_end;
    for (int s = 0; s < NumSlots; s++) begin
      for (int h = 0; h < NumHalves; h++) begin
        region_end = add_offset(state.slot[s].block[h].harq_addr,
                                OffsetWidth'(ncb_stride(earlier.ncb)));
        if (write && earlier.harq_combine && earlier.phase == JobRun
            && state.slot[s].phase != SlotFree && state.slot[s].block[h].valid
            && state.slot[s].block[h].job == !job
            && range_end_t'(state.slot[s].block[h].harq_addr) < access_end
            && range_end_t'(addr) < region_end) begin
          blocked = 1'b1;
        end
      end
    end
    return state.oldest_job == !job && blocked;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
