module ewh_apb_regs
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned RetiredCountWidth = $clog2(RetiredWays + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    // verilator lint_off UNUSEDSIGNAL
    // bits outside the register fields ignore writes
    input  logic [31:0] pwdata_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    input tx_state_t    [NumThreads-1:0]                      tx_state_i,
    input logic         [NumThreads-1:0]                      tx_commit_i,
    input logic         [NumThreads-1:0]                      tx_abort_i,
    input abort_cause_e [NumThreads-1:0]                      tx_abort_cause_i,
    input logic         [NumThreads-1:0][AbortCountWidth-1:0] consecutive_aborts_i,
    input logic         [NumThreads-1:0][       RunWidth-1:0] retry_run_i,
    input logic         [NumThreads-1:0]                      held_cycle_i,
    input logic         [NumThreads-1:0]                      held_begin_i,

    input ecc_report_t  [     EccReporters-1:0] ecc_report_i,
    input logic                                 data_inject_done_i,
    input logic                                 tag_inject_done_i,
    input logic                                 fatal_i,
    input logic                                 retire_full_i,
    input logic         [RetiredCountWidth-1:0] retired_count_i,
    input retired_way_t [      RetiredWays-1:0] retired_way_i,

    output mode_cfg_t   mode_o,
    output logic        mode_write_o,
    output ecc_inject_t data_inject_o,
    output ecc_inject_t tag_inject_o,
    output logic        err_irq_o
);

  typedef logic [11:0] apb_addr_t;
  typedef logic [31:0] apb_data_t;

  localparam apb_addr_t AddrId = 12'h000;
  localparam apb_addr_t AddrVersion = 12'h004;
  localparam apb_addr_t AddrControl = 12'h008;
  localparam apb_addr_t AddrBudget = 12'h00C;
  localparam apb_addr_t AddrWayMask = 12'h010;
  localparam apb_addr_t AddrStatus = 12'h014;
  localparam apb_addr_t AddrAbortRun = 12'h018;
  localparam apb_addr_t AddrPredictor = 12'h01C;
  localparam apb_addr_t AddrHoldCap = 12'h020;
  localparam apb_addr_t AddrErrStatus = 12'h080;
  localparam apb_addr_t AddrErrIrqEnable = 12'h084;
  localparam apb_addr_t AddrErrLog = 12'h088;
  localparam apb_addr_t AddrErrLogLine = 12'h08C;
  localparam apb_addr_t AddrErrLogLineHi = 12'h090;
  localparam apb_addr_t AddrErrTagCorrected = 12'h094;
  localparam apb_addr_t AddrErrTagUncorrected = 12'h098;
  localparam apb_addr_t AddrErrDataCorrected = 12'h09C;
  localparam apb_addr_t AddrErrDataUncorrected = 12'h0A0;
  localparam apb_addr_t AddrErrInject = 12'h0A4;
  localparam apb_addr_t AddrRetiredCount = 12'h0A8;

  // entry i of the retired-way table at 0x0C0 + 0x4*i
  localparam apb_addr_t RetiredBase = 12'h0C0;
  localparam apb_addr_t RetiredStride = 12'h004;
  localparam int unsigned RetiredWayLsb = 8;
  localparam int unsigned RetiredValidBit = 31;

  // held counters of thread t at 0x024 + 0x8*t, BEGINs then cycles
  localparam apb_addr_t HeldBase = 12'h024;
  localparam apb_addr_t HeldStride = 12'h008;

  // counter block of thread t at 0x040 + 0x20*t, slot 0 commits, slot c aborts of cause c
  localparam int unsigned CounterBlockShift = 5;
  localparam int unsigned CounterSlots = AbortCauses + 1;
  localparam int unsigned CounterWidth = Cfg.CounterWidth;
  localparam apb_addr_t CounterBase = 12'h040;
  localparam apb_data_t IdValue = 32'h4557_4801;

  // release 1.2
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd2;
  localparam apb_data_t VersionValue = {16'h0000, VersionMajor, VersionMinor};

  localparam int unsigned StatusStride = 16;
  localparam logic [BudgetWidth-1:0] BudgetReset = BudgetWidth'(256);
  localparam logic [BudgetWidth-1:0] BudgetMin = BudgetWidth'(Cfg.BudgetMin);
  localparam logic [BudgetWidth-1:0] BudgetMax = BudgetWidth'(Cfg.BudgetMax);

  // retry predictor settings
  localparam logic [BackoffLimitWidth-1:0] BackoffLimitReset = BackoffLimitWidth'(4);
  localparam logic [BackoffLimitWidth-1:0] BackoffLimitMin = BackoffLimitWidth'(1);
  localparam logic [BackoffLimitWidth-1:0] BackoffLimitMax = BackoffLimitWidth'(6);
  localparam logic [RunWidth-1:0] FallbackRunReset = RunWidth'(16);
  localparam logic [HoldWidth-1:0] HoldCapReset = HoldWidth'(512);
  localparam int unsigned FallbackRunLsb = 8;
  localparam int unsigned PredictorBit = 3;
  localparam int unsigned RunLsb = 8;

  // error status bits, also the interrupt enables
  localparam int unsigned ErrStatusWidth = 5;
  localparam int unsigned ErrCorrected = 0;
  localparam int unsigned ErrUncorrected = 1;
  localparam int unsigned ErrFatal = 2;
  localparam int unsigned ErrLogOverflow = 3;
  localparam int unsigned ErrRetireFull = 4;

  // error log fields
  localparam int unsigned LogCopyLsb = 1;
  localparam int unsigned LogUncorrectableBit = 3;
  localparam int unsigned LogLineKnownBit = 4;
  localparam int unsigned LogSetLsb = 5;
  localparam int unsigned LogWayLsb = 12;
  localparam int unsigned LogWordLsb = 15;
  localparam int unsigned LogSyndromeLsb = 18;
  localparam int unsigned LogValidBit = 31;
  localparam int unsigned LineHiWidth = LineAddrWidth - 32;

  // injection fields
  localparam int unsigned InjectArmedBit = 0;
  localparam int unsigned InjectTagBit = 1;
  localparam int unsigned InjectTwoBit = 2;
  localparam int unsigned InjectFirstLsb = 8;
  localparam int unsigned InjectSecondLsb = 16;

  // error counters: tag corrected, tag uncorrected, data corrected, data uncorrected
  localparam int unsigned ErrCounters = 4;
  localparam int unsigned ReportCountWidth = $clog2(EccReporters + 1);
  localparam int unsigned ErrSumWidth =
      ((CounterWidth > ReportCountWidth) ? CounterWidth : ReportCountWidth) + 1;

  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [ReportCountWidth-1:0] report_count_t;

  if (NumThreads != 2) begin : g_thread_check
    $error("the register map is laid out for two threads");
  end

  // configuration limits
  if ((CounterWidth < 1) || (CounterWidth > 32)) begin : g_counter_check
    $error("CounterWidth must lie between 1 and 32");
  end

  // both limits must admit the reset budget of 256
  if ((Cfg.BudgetMin < 1) || (Cfg.BudgetMin > 32'(BudgetReset))) begin : g_budget_min_check
    $error("BudgetMin must lie between 1 and 256");
  end

  if ((Cfg.BudgetMax < 32'(BudgetReset)) ||
      (Cfg.BudgetMax >= 2 ** BudgetWidth)) begin : g_budget_max_check
    $error("BudgetMax must lie between 256 and 2047");
  end

  if ((Cfg.MshrEntries < 2) || (Cfg.MshrEntries > TxnWbBase - TxnMshrBase)) begin : g_mshr_check
    $error("MshrEntries must lie between 2 and 16, the MSHR range of fabric IDs");
  end

  if ((Cfg.MshrTargets < 2) || (Cfg.MshrTargets > 16)) begin : g_target_check
    $error("MshrTargets must lie between 2 and 16");
  end

  if (Cfg.MshrReserved >= Cfg.MshrEntries) begin : g_reserve_check
    $error("MshrReserved must be below MshrEntries");
  end

  if ((Cfg.MshrActiveWindow < 1) || (Cfg.MshrActiveWindow > 1024)) begin : g_window_check
    $error("MshrActiveWindow must lie between 1 and 1024");
  end

  if ((Cfg.FillBuffers < 1) || (Cfg.FillBuffers > Cfg.MshrEntries)) begin : g_fill_check
    $error("FillBuffers must lie between 1 and MshrEntries");
  end

  if ((Cfg.WbEntries < 1) || (Cfg.WbEntries > TxnDeviceBase - TxnWbBase)) begin : g_wb_check
    $error("WbEntries must lie between 1 and 8, the write-back range of fabric IDs");
  end

  if ((Cfg.TrackerEntries < 2) || (Cfg.TrackerEntries > 64)) begin : g_tracker_check
    $error("TrackerEntries must lie between 2 and 64");
  end

  if ((Cfg.SigBits < 64) || (Cfg.SigBits > 65536) ||
      ((Cfg.SigBits & (Cfg.SigBits - 1)) != 0)) begin : g_signature_check
    $error("SigBits must be a power of two between 64 and 65536");
  end

  if ((Cfg.SigFilters < 1) || (Cfg.SigFilters > 8)) begin : g_filter_check
    $error("SigFilters must lie between 1 and 8");
  end

  if ((Cfg.ReserveWait < 1) || (Cfg.ReserveWait > 255)) begin : g_wait_check
    $error("ReserveWait must lie between 1 and 255");
  end

  if ((LineAddrWidth <= 32) || (LineAddrWidth > 64) || (SetWidth > 7) ||
      (WayWidth > 3)) begin : g_log_check
    $error("the error log fields do not hold the line, set or way");
  end

  logic ready_q;
  conflict_policy_e policy_q;
  capacity_mode_e capacity_q;
  overflow_mode_e overflow_q;
  logic [BudgetWidth-1:0] budget_q;
  logic [NumThreads-1:0][Ways-1:0] way_mask_q;
  counter_t [NumThreads-1:0][CounterSlots-1:0] counter_q;
  logic predictor_q;
  logic [BackoffLimitWidth-1:0] backoff_limit_q;
  logic [RunWidth-1:0] fallback_run_q;
  logic [HoldWidth-1:0] hold_cap_q;
  counter_t [NumThreads-1:0] held_begins_q;
  counter_t [NumThreads-1:0] held_cycles_q;

  // decode
  logic access;
  logic aligned;
  logic sel_id;
  logic sel_version;
  logic sel_control;
  logic sel_budget;
  logic sel_way_mask;
  logic sel_status;
  logic sel_abort_run;
  logic sel_predictor;
  logic sel_hold_cap;
  logic sel_err_status;
  logic sel_err_irq_enable;
  logic sel_err_log;
  logic sel_err_log_line;
  logic sel_err_log_line_hi;
  logic [ErrCounters-1:0] sel_err_counter;
  logic sel_err_inject;
  logic sel_retired_count;
  logic [RetiredWays-1:0] sel_retired_way;
  logic [NumThreads-1:0] sel_held_begins;
  logic [NumThreads-1:0] sel_held_cycles;
  logic sel_counter;
  logic [CounterBlockShift-3:0] counter_slot;
  logic counter_thread;
  logic apb_addr_in_counters;
  apb_addr_t counter_offset;

  assign access = psel_i && penable_i && ready_q;
  assign aligned = paddr_i[1:0] == 2'b00;
  assign sel_id = paddr_i == AddrId;
  assign sel_version = paddr_i == AddrVersion;
  assign sel_control = paddr_i == AddrControl;
  assign sel_budget = paddr_i == AddrBudget;
  assign sel_way_mask = paddr_i == AddrWayMask;
  assign sel_status = paddr_i == AddrStatus;
  assign sel_abort_run = paddr_i == AddrAbortRun;
  assign sel_predictor = paddr_i == AddrPredictor;
  assign sel_hold_cap = paddr_i == AddrHoldCap;
  assign sel_err_status = paddr_i == AddrErrStatus;
  assign sel_err_irq_enable = paddr_i == AddrErrIrqEnable;
  assign sel_err_log = paddr_i == AddrErrLog;
  assign sel_err_log_line = paddr_i == AddrErrLogLine;
  assign sel_err_log_line_hi = paddr_i == AddrErrLogLineHi;
  assign sel_err_counter[0] = paddr_i == AddrErrTagCorrected;
  assign sel_err_counter[1] = paddr_i == AddrErrTagUncorrected;
  assign sel_err_counter[2] = paddr_i == AddrErrDataCorrected;
  assign sel_err_counter[3] = paddr_i == AddrErrDataUncorrected;
  assign sel_err_inject = paddr_i == AddrErrInject;
  assign sel_retired_count = paddr_i == AddrRetiredCount;

  for (genvar entry = 0; entry < RetiredWays; entry++) begin : g_retired_select
    assign sel_retired_way[entry] = paddr_i == RetiredBase + apb_addr_t'(entry) * RetiredStride;
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_held_select
    assign sel_held_begins[thread] = paddr_i == HeldBase + apb_addr_t'(thread) * HeldStride;
    assign sel_held_cycles[thread] = paddr_i == HeldBase + apb_addr_t'(thread) * HeldStride +
        apb_addr_t'(4);
  end

  assign counter_offset = paddr_i - CounterBase;
  assign apb_addr_in_counters = (paddr_i >= CounterBase) &&
      (counter_offset < apb_addr_t'(NumThreads << CounterBlockShift));
  assign counter_thread = counter_offset[CounterBlockShift];
  assign counter_slot = counter_offset[CounterBlockShift-1:2];
  assign sel_counter = apb_addr_in_counters && aligned && (32'(counter_slot) < CounterSlots);

  // write checks
  logic any_active;
  logic writable;
  logic mapped;
  logic budget_ok;
  logic way_mask_ok;
  logic predictor_ok;
  logic [BackoffLimitWidth-1:0] backoff_limit_wdata;
  logic [RunWidth-1:0] fallback_run_wdata;
  logic err_writable;
  logic inject_ok;
  logic [CodeBitWidth-1:0] inject_first_wdata;
  logic [CodeBitWidth-1:0] inject_second_wdata;
  logic [CodeBitWidth:0] inject_code_width;
  logic error;
  logic write_ok;
  logic [BudgetWidth-1:0] budget_wdata;
  logic [NumThreads-1:0][Ways-1:0] way_mask_wdata;

  always_comb begin
    any_active = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      any_active = any_active | tx_state_i[thread].active;
    end
  end

  assign budget_wdata = pwdata_i[BudgetWidth-1:0];
  assign way_mask_wdata = pwdata_i[NumThreads*Ways-1:0];
  assign budget_ok = (budget_wdata >= BudgetMin) && (budget_wdata <= BudgetMax);
  assign backoff_limit_wdata = pwdata_i[BackoffLimitWidth-1:0];
  assign fallback_run_wdata = pwdata_i[FallbackRunLsb+:RunWidth];
  assign predictor_ok = (backoff_limit_wdata >= BackoffLimitMin) &&
      (backoff_limit_wdata <= BackoffLimitMax) && (fallback_run_wdata != '0);

  // a bit index must lie inside the codeword of the chosen array
  assign inject_first_wdata = pwdata_i[InjectFirstLsb+:CodeBitWidth];
  assign inject_second_wdata = pwdata_i[InjectSecondLsb+:CodeBitWidth];
  assign inject_code_width = pwdata_i[InjectTagBit] ? (CodeBitWidth + 1)'(TagCodeWidth) :
      (CodeBitWidth + 1)'(DataCodeWidth);
  assign inject_ok = ({1'b0, inject_first_wdata} < inject_code_width) &&
      (!pwdata_i[InjectTwoBit] || ({1'b0, inject_second_wdata} < inject_code_width));

  always_comb begin
    way_mask_ok = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (way_mask_wdata[thread] == '0) begin
        way_mask_ok = 1'b0;
      end
    end
  end

  // the mode registers take writes only outside transactions, the error registers at any time
  assign writable = sel_control || sel_budget || sel_way_mask || sel_predictor || sel_hold_cap;
  assign err_writable = sel_err_status || sel_err_irq_enable || sel_err_log || sel_err_inject;
  assign mapped = sel_id || sel_version || writable || err_writable || sel_status ||
      sel_abort_run || sel_counter || sel_err_log_line || sel_err_log_line_hi ||
      (sel_err_counter != '0) || (sel_held_begins != '0) || (sel_held_cycles != '0) ||
      sel_retired_count || (sel_retired_way != '0);

  always_comb begin
    error = 1'b0;
    if (!mapped) begin
      error = 1'b1;
    end else if (pwrite_i) begin
      if (err_writable) begin
        error = sel_err_inject && !inject_ok;
      end else if (!writable || any_active) begin
        error = 1'b1;
      end else if (sel_budget && !budget_ok) begin
        error = 1'b1;
      end else if (sel_way_mask && !way_mask_ok) begin
        error = 1'b1;
      end else if (sel_predictor && !predictor_ok) begin
        error = 1'b1;
      end
    end
  end

  assign write_ok = access && pwrite_i && !error;

  // mode registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      policy_q <= PolicyRequesterWins;
      capacity_q <= CapacityShared;
      overflow_q <= OverflowAbort;
      budget_q <= BudgetReset;
      way_mask_q <= '1;
      predictor_q <= 1'b0;
      backoff_limit_q <= BackoffLimitReset;
      fallback_run_q <= FallbackRunReset;
      hold_cap_q <= HoldCapReset;
    end else begin
      ready_q <= 1'b1;
      if (write_ok && sel_control) begin
        policy_q <= conflict_policy_e'(pwdata_i[0]);
        capacity_q <= capacity_mode_e'(pwdata_i[1]);
        overflow_q <= overflow_mode_e'(pwdata_i[2]);
        predictor_q <= pwdata_i[PredictorBit];
      end
      if (write_ok && sel_predictor) begin
        backoff_limit_q <= backoff_limit_wdata;
        fallback_run_q  <= fallback_run_wdata;
      end
      if (write_ok && sel_hold_cap) begin
        hold_cap_q <= pwdata_i[HoldWidth-1:0];
      end
      if (write_ok && sel_budget) begin
        budget_q <= budget_wdata;
      end
      if (write_ok && sel_way_mask) begin
        way_mask_q <= way_mask_wdata;
      end
    end
  end

  // event counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (tx_commit_i[thread]) begin
          counter_q[thread][0] <= counter_q[thread][0] + counter_t'(1);
        end
        for (int slot = 1; slot < CounterSlots; slot++) begin
          if (tx_abort_i[thread] && (32'(tx_abort_cause_i[thread]) == slot)) begin
            counter_q[thread][slot] <= counter_q[thread][slot] + counter_t'(1);
          end
        end
      end
    end
  end

  // held BEGINs and cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_begins_q <= '0;
      held_cycles_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (held_begin_i[thread]) begin
          held_begins_q[thread] <= held_begins_q[thread] + counter_t'(1);
        end
        if (held_cycle_i[thread]) begin
          held_cycles_q[thread] <= held_cycles_q[thread] + counter_t'(1);
        end
      end
    end
  end

  // error reports and retire events, registered on entry
  ecc_report_t [EccReporters-1:0] report_q;
  logic fatal_q;
  logic retire_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
      fatal_q <= 1'b0;
      retire_full_q <= 1'b0;
    end else begin
      report_q <= ecc_report_i;
      fatal_q <= fatal_i;
      retire_full_q <= retire_full_i;
    end
  end

  // reports of the cycle by kind, and the lowest reporter
  report_count_t [ErrCounters-1:0] report_count;
  logic any_report;
  logic extra_report;
  ecc_report_t first_report;

  always_comb begin
    report_count = '0;
    any_report   = 1'b0;
    extra_report = 1'b0;
    first_report = '0;
    for (int index = 0; index < EccReporters; index++) begin
      if (report_q[index].valid) begin
        report_count[{!report_q[index].tag, report_q[index].uncorrectable}] += report_count_t'(1);
        extra_report = extra_report || any_report;
        if (!any_report) begin
          first_report = report_q[index];
        end
        any_report = 1'b1;
      end
    end
  end

  // saturating error counters
  counter_t [ErrCounters-1:0] err_counter_q;
  logic [ErrCounters-1:0][ErrSumWidth-1:0] err_counter_sum;

  for (genvar kind = 0; kind < ErrCounters; kind++) begin : g_err_counter
    assign err_counter_sum[kind] = ErrSumWidth'(err_counter_q[kind]) +
        ErrSumWidth'(report_count[kind]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_counter_q[kind] <= '0;
      end else if (err_counter_sum[kind][ErrSumWidth-1:CounterWidth] != '0) begin
        err_counter_q[kind] <= '1;
      end else begin
        err_counter_q[kind] <= err_counter_sum[kind][CounterWidth-1:0];
      end
    end
  end

  // error log: a clear and a new error in one cycle log the new error; fields that the kind of
  // error leaves open are logged as zero
  ecc_report_t log_q;
  logic log_clear;
  logic log_armed;
  logic log_take;

  assign log_clear = write_ok && sel_err_log && pwdata_i[LogValidBit];
  assign log_armed = !log_q.valid || log_clear;
  assign log_take  = any_report && log_armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else begin
      if (log_take) begin
        log_q <= first_report;
        if (first_report.tag) begin
          log_q.syndrome <= MaxCheckWidth'(first_report.syndrome[TagCheckWidth-1:0]);
          log_q.word <= '0;
        end else begin
          log_q.copy <= CopyLoad0;
        end
        if (!first_report.line_known) begin
          log_q.line <= '0;
        end
      end else if (log_clear) begin
        log_q.valid <= 1'b0;
      end
    end
  end

  // error status, a new event winning over a clear in the same cycle
  logic [ErrStatusWidth-1:0] err_status_q;
  logic [ErrStatusWidth-1:0] err_status_set;
  logic [ErrStatusWidth-1:0] err_status_clear;
  logic [ErrStatusWidth-1:0] err_irq_enable_q;
  logic err_irq_q;

  always_comb begin
    err_status_set = '0;
    err_status_set[ErrCorrected] = (report_count[0] != '0) || (report_count[2] != '0);
    err_status_set[ErrUncorrected] = (report_count[1] != '0) || (report_count[3] != '0);
    err_status_set[ErrLogOverflow] = extra_report || (any_report && !log_armed);
    err_status_set[ErrFatal] = fatal_q;
    err_status_set[ErrRetireFull] = retire_full_q;
  end

  assign err_status_clear = (write_ok && sel_err_status) ? pwdata_i[ErrStatusWidth-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      err_irq_enable_q <= '0;
      err_irq_q <= 1'b0;
    end else begin
      err_status_q <= (err_status_q & ~err_status_clear) | err_status_set;
      if (write_ok && sel_err_irq_enable) begin
        err_irq_enable_q <= pwdata_i[ErrStatusWidth-1:0];
      end
      err_irq_q <= (err_status_q & err_irq_enable_q) != '0;
    end
  end

  assign err_irq_o = err_irq_q;

  // injection request, cleared when the chosen array reports it applied
  logic inject_armed_q;
  logic inject_tag_q;
  logic inject_two_q;
  logic [CodeBitWidth-1:0] inject_first_q;
  logic [CodeBitWidth-1:0] inject_second_q;
  logic inject_done;

  assign inject_done = inject_tag_q ? tag_inject_done_i : data_inject_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q <= 1'b0;
      inject_tag_q <= 1'b0;
      inject_two_q <= 1'b0;
      inject_first_q <= '0;
      inject_second_q <= '0;
    end else begin
      if (write_ok && sel_err_inject) begin
        inject_armed_q <= pwdata_i[InjectArmedBit];
        inject_tag_q <= pwdata_i[InjectTagBit];
        inject_two_q <= pwdata_i[InjectTwoBit];
        inject_first_q <= inject_first_wdata;
        inject_second_q <= inject_second_wdata;
      end else if (inject_armed_q && inject_done) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  always_comb begin
    data_inject_o = '0;
    data_inject_o.valid = inject_armed_q && !inject_tag_q;
    data_inject_o.tag = 1'b0;
    data_inject_o.two = inject_two_q;
    data_inject_o.first = inject_first_q;
    data_inject_o.second = inject_second_q;
    tag_inject_o = data_inject_o;
    tag_inject_o.valid = inject_armed_q && inject_tag_q;
    tag_inject_o.tag = 1'b1;
  end

  // read data
  apb_data_t status;
  apb_data_t abort_run;
  apb_data_t read_data;

  always_comb begin
    status = '0;
    abort_run = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      status[thread*StatusStride+:DepthWidth] = tx_state_i[thread].depth;
      status[thread*StatusStride+DepthWidth] = tx_state_i[thread].active;
      status[thread*StatusStride+DepthWidth+1] = tx_state_i[thread].aborted;
      status[thread*StatusStride+DepthWidth+2] = tx_state_i[thread].draining;
      status[thread*StatusStride+RunLsb+:RunWidth] = retry_run_i[thread];
      abort_run[thread*AbortCountWidth+:AbortCountWidth] = consecutive_aborts_i[thread];
    end
  end

  always_comb begin
    read_data = '0;
    case (1'b1)
      sel_id: read_data = IdValue;
      sel_version: read_data = VersionValue;
      sel_control: read_data = 32'({predictor_q, overflow_q, capacity_q, policy_q});
      sel_budget: read_data = 32'(budget_q);
      sel_way_mask: read_data = 32'(way_mask_q);
      sel_status: read_data = status;
      sel_abort_run: read_data = abort_run;
      sel_counter: read_data = 32'(counter_q[counter_thread][counter_slot]);
      sel_predictor: begin
        read_data[BackoffLimitWidth-1:0] = backoff_limit_q;
        read_data[FallbackRunLsb+:RunWidth] = fallback_run_q;
      end
      sel_hold_cap: read_data = 32'(hold_cap_q);
      sel_err_status: read_data = 32'(err_status_q);
      sel_err_irq_enable: read_data = 32'(err_irq_enable_q);
      sel_err_log: begin
        read_data[LogValidBit] = log_q.valid;
        read_data[0] = log_q.tag;
        read_data[LogCopyLsb+:2] = log_q.copy;
        read_data[LogUncorrectableBit] = log_q.uncorrectable;
        read_data[LogLineKnownBit] = log_q.line_known;
        read_data[LogSetLsb+:SetWidth] = log_q.set;
        read_data[LogWayLsb+:WayWidth] = log_q.way;
        read_data[LogWordLsb+:WordIndexWidth] = log_q.word;
        read_data[LogSyndromeLsb+:MaxCheckWidth] = log_q.syndrome;
      end
      sel_err_log_line: read_data = log_q.line[31:0];
      sel_err_log_line_hi: read_data = 32'(log_q.line[32+:LineHiWidth]);
      sel_retired_count: read_data = 32'(retired_count_i);
      sel_err_inject: begin
        read_data[InjectArmedBit] = inject_armed_q;
        read_data[InjectTagBit] = inject_tag_q;
        read_data[InjectTwoBit] = inject_two_q;
        read_data[InjectFirstLsb+:CodeBitWidth] = inject_first_q;
        read_data[InjectSecondLsb+:CodeBitWidth] = inject_second_q;
      end
      default: read_data = '0;
    endcase
    for (int kind = 0; kind < ErrCounters; kind++) begin
      if (sel_err_counter[kind]) begin
        read_data = 32'(err_counter_q[kind]);
      end
    end
    for (int entry = 0; entry < RetiredWays; entry++) begin
      if (sel_retired_way[entry] && retired_way_i[entry].valid) begin
        read_data = '0;
        read_data[RetiredValidBit] = 1'b1;
        read_data[RetiredWayLsb+:WayWidth] = retired_way_i[entry].way;
        read_data[SetWidth-1:0] = retired_way_i[entry].set;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (sel_held_begins[thread]) begin
        read_data = 32'(held_begins_q[thread]);
      end
      if (sel_held_cycles[thread]) begin
        read_data = 32'(held_cycles_q[thread]);
      end
    end
  end

  assign prdata_o = (access && !pwrite_i) ? read_data : '0;
  assign pready_o = ready_q;
  assign pslverr_o = access && error;
  assign mode_write_o = write_ok && writable;

  always_comb begin
    mode_o = '0;
    mode_o.policy = policy_q;
    mode_o.capacity = capacity_q;
    mode_o.overflow = overflow_q;
    mode_o.budget = budget_q;
    mode_o.way_mask = way_mask_q;
    mode_o.predictor = predictor_q;
    mode_o.backoff_limit = backoff_limit_q;
    mode_o.fallback_run = fallback_run_q;
    mode_o.hold_cap = hold_cap_q;
  end

`ifndef SYNTHESIS
  logic [ 24+RetiredWays:0] selects;
  logic [$bits(mode_o)-1:0] mode_q;

  assign selects = {
    sel_id,
    sel_version,
    sel_control,
    sel_budget,
    sel_way_mask,
    sel_status,
    sel_abort_run,
    sel_predictor,
    sel_hold_cap,
    sel_err_status,
    sel_err_irq_enable,
    sel_err_log,
    sel_err_log_line,
    sel_err_log_line_hi,
    sel_err_counter,
    sel_err_inject,
    sel_retired_count,
    sel_retired_way,
    sel_held_begins,
    sel_held_cycles,
    sel_counter
  };
  assign mode_q = mode_o;

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(selects));
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_write_o |-> !any_active);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (budget_q >= BudgetMin) && (budget_q <= BudgetMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (backoff_limit_q >= BackoffLimitMin) && (backoff_limit_q <= BackoffLimitMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fallback_run_q != '0);
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_mask_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) way_mask_q[thread] != '0);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |=> $stable(mode_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |=> $stable(mode_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(data_inject_o.valid && tag_inject_o.valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_armed_q |-> (32'(inject_first_q) < (inject_tag_q ? TagCodeWidth : DataCodeWidth)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (inject_armed_q && inject_two_q) |->
      (32'(inject_second_q) < (inject_tag_q ? TagCodeWidth : DataCodeWidth)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(retired_count_i) <= RetiredWays);
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_take |=> log_q.valid);
`endif

endmodule
