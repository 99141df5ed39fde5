module ewh_apb_regs
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads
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

    output mode_cfg_t mode_o,
    output logic      mode_write_o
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

  // held counters of thread t at 0x024 + 0x8*t, BEGINs then cycles; the blocks at 0x040 have one
  // free slot per thread only
  localparam apb_addr_t HeldBase = 12'h024;
  localparam apb_addr_t HeldStride = 12'h008;

  // counter block of thread t at 0x040 + 0x20*t, slot 0 commits, slot c aborts of cause c
  localparam int unsigned CounterBlockShift = 5;
  localparam int unsigned CounterSlots = AbortCauses + 1;
  localparam int unsigned CounterWidth = Cfg.CounterWidth;
  localparam apb_addr_t CounterBase = 12'h040;
  localparam apb_data_t IdValue = 32'h4557_4801;

  // release 1.0
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;
  localparam apb_data_t VersionValue = {16'h0000, VersionMajor, VersionMinor};

  localparam int unsigned StatusStride = 16;
  localparam logic [BudgetWidth-1:0] BudgetReset = BudgetWidth'(256);
  localparam logic [BudgetWidth-1:0] BudgetMin = BudgetWidth'(Cfg.BudgetMin);
  localparam logic [BudgetWidth-1:0] BudgetMax = BudgetWidth'(Cfg.BudgetMax);

  // retry predictor settings
  localparam logic [BackoffLimitWidth-1:0] BackoffLimitReset = BackoffLimitWidth'(5);
  localparam logic [BackoffLimitWidth-1:0] BackoffLimitMin = BackoffLimitWidth'(2);
  localparam logic [BackoffLimitWidth-1:0] BackoffLimitMax = BackoffLimitWidth'(6);
  localparam logic [RunWidth-1:0] FallbackRunReset = RunWidth'(16);
  localparam logic [HoldWidth-1:0] HoldCapReset = HoldWidth'(4096);
  localparam int unsigned FallbackRunLsb = 8;
  localparam int unsigned PredictorBit = 3;
  localparam int unsigned RunLsb = 8;

  typedef logic [CounterWidth-1:0] counter_t;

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

  always_comb begin
    way_mask_ok = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (way_mask_wdata[thread] == '0) begin
        way_mask_ok = 1'b0;
      end
    end
  end

  assign writable = sel_control || sel_budget || sel_way_mask || sel_predictor || sel_hold_cap;
  assign mapped = sel_id || sel_version || writable || sel_status || sel_abort_run || sel_counter ||
      (sel_held_begins != '0) || (sel_held_cycles != '0);

  always_comb begin
    error = 1'b0;
    if (!mapped) begin
      error = 1'b1;
    end else if (pwrite_i) begin
      if (!writable || any_active) begin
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
      default: read_data = '0;
    endcase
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
  logic [13:0] selects;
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
`endif

endmodule
