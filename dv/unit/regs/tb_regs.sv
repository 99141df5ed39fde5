module tb_regs;
  import ewh_pkg::*;

  localparam int unsigned Threads = 2;
  localparam int unsigned Ports = TrackerPorts;
  // The snoop port takes a cycle after the other ports, which the tracker model here does not
  // follow, so these tests use the local ports and the snoop port's late take is left to the
  // tracker's own property testbench and proof.
  localparam int unsigned LocalPort = 1;
  localparam int unsigned TrackerSize = 8;
  localparam core_id_t CoreId = 6'h2A;

  // register map
  localparam logic [11:0] OffsetId = 12'h000;
  localparam logic [11:0] OffsetVersion = 12'h004;
  localparam logic [11:0] OffsetControl = 12'h008;
  localparam logic [11:0] OffsetBudget = 12'h00C;
  localparam logic [11:0] OffsetWayMask = 12'h010;
  localparam logic [11:0] OffsetStatus = 12'h014;
  localparam logic [11:0] OffsetAbortRun = 12'h018;
  localparam logic [11:0] OffsetPredictor = 12'h01C;
  localparam logic [11:0] OffsetHoldCap = 12'h020;
  localparam logic [31:0] IdValue = 32'h4557_4801;
  localparam logic [11:0] OffsetErrStatus = 12'h080;
  localparam logic [11:0] OffsetErrIrqEnable = 12'h084;
  localparam logic [11:0] OffsetErrLog = 12'h088;
  localparam logic [11:0] OffsetErrLogLine = 12'h08C;
  localparam logic [11:0] OffsetErrLogLineHi = 12'h090;
  localparam logic [11:0] OffsetErrTagCorrected = 12'h094;
  localparam logic [11:0] OffsetErrTagUncorrected = 12'h098;
  localparam logic [11:0] OffsetErrDataCorrected = 12'h09C;
  localparam logic [11:0] OffsetErrDataUncorrected = 12'h0A0;
  localparam logic [11:0] OffsetErrInject = 12'h0A4;
  localparam logic [11:0] OffsetRetiredCount = 12'h0A8;
  localparam logic [11:0] OffsetRetiredWayBase = 12'h0C0;
  localparam logic [31:0] VersionValue = 32'h0000_0102;
  localparam int unsigned CounterKinds = 8;

  // error counters in map order, status and enable bits, codeword widths of the two arrays
  localparam int unsigned ErrCounterKinds = 4;
  localparam logic [11:0] ErrCounterOffsets[ErrCounterKinds] = '{
      OffsetErrTagCorrected,
      OffsetErrTagUncorrected,
      OffsetErrDataCorrected,
      OffsetErrDataUncorrected
  };
  localparam int unsigned StatusCorrected = 0;
  localparam int unsigned StatusUncorrected = 1;
  localparam int unsigned StatusFatal = 2;
  localparam int unsigned StatusLogOverflow = 3;
  localparam int unsigned StatusRetireFull = 4;
  localparam int unsigned TableEntries = 8;
  localparam int unsigned DataCode = 64 + 1 + 8;
  localparam int unsigned TagCode = LineAddrWidth - SetWidth + 7;
  localparam logic [31:0] CounterLimit = 32'hFFFF_FFFF;

  typedef enum int {
    KindCommit     = 0,
    KindConflict   = 1,
    KindCapacity   = 2,
    KindExplicit   = 3,
    KindInterrupt  = 4,
    KindNesting    = 5,
    KindDisallowed = 6,
    KindError      = 7
  } counter_kind_e;

  function automatic logic [11:0] counter_offset(int thread, counter_kind_e kind);
    return 12'h040 + 12'(32 * thread) + 12'(4 * int'(kind));
  endfunction

  function automatic logic [11:0] held_begins_offset(int thread);
    return 12'h024 + 12'(8 * thread);
  endfunction

  function automatic logic [11:0] held_cycles_offset(int thread);
    return 12'h028 + 12'(8 * thread);
  endfunction

  function automatic counter_kind_e kind_of(abort_cause_e cause);
    case (cause)
      CauseConflict: return KindConflict;
      CauseCapacity: return KindCapacity;
      CauseExplicit: return KindExplicit;
      CauseInterrupt: return KindInterrupt;
      CauseNesting: return KindNesting;
      CauseDisallowed: return KindDisallowed;
      CauseError: return KindError;
      default: begin
        $fatal(1, "abort without a cause");
        return KindCommit;
      end
    endcase
  endfunction

  // clock, time base and reset
  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  timestamp_t time_base = 48'h0000_1000_0000;
  timestamp_t time_now;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  assign time_now = time_base + timestamp_t'(cycle);

  task automatic set_time(timestamp_t value);
    time_base = value - timestamp_t'(cycle);
  endtask

  // stimulus
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  tx_state_t [Threads-1:0] tx_state;
  logic [Threads-1:0] tx_begin;
  logic [Threads-1:0] tx_commit;
  logic [Threads-1:0] tx_abort;
  abort_cause_e [Threads-1:0] tx_cause;
  age_t [Threads-1:0] tx_age;
  logic [Threads-1:0][AbortCountWidth-1:0] consecutive_aborts;
  logic [Threads-1:0][RunWidth-1:0] retry_run;
  logic [Threads-1:0] held_cycle;
  logic [Threads-1:0] held_begin;
  logic [Threads-1:0] tx_abandon;
  refuse_query_t [Ports-1:0] query;
  refuse_query_t [Ports-1:0] release_req;
  logic [Ports-1:0] allowed;
  logic [Ports-1:0] take;
  thread_t snoop_holder;
  logic [Threads-1:0] snoop_refused_by;

  // the snoop port names the refusing thread beside its take
  always_ff @(posedge clk) begin
    snoop_holder <= query[TrackerSnoop].holder;
  end

  assign snoop_refused_by = take[TrackerSnoop] ? (Threads'(1) << snoop_holder) : '0;
  mode_cfg_t mode;
  logic mode_write;
  ecc_report_t [EccReporters-1:0] ecc_report;
  logic data_inject_done;
  logic tag_inject_done;
  ecc_inject_t data_inject;
  ecc_inject_t tag_inject;
  logic err_irq;
  logic fatal;
  logic retire_full;
  logic [3:0] retired_count;
  retired_way_t [TableEntries-1:0] retired_way;

  ewh_apb_regs u_regs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .tx_state_i(tx_state),
      .tx_commit_i(tx_commit),
      .tx_abort_i(tx_abort),
      .tx_abort_cause_i(tx_cause),
      .consecutive_aborts_i(consecutive_aborts),
      .retry_run_i(retry_run),
      .held_cycle_i(held_cycle),
      .held_begin_i(held_begin),
      .ecc_report_i(ecc_report),
      .data_inject_done_i(data_inject_done),
      .tag_inject_done_i(tag_inject_done),
      .fatal_i(fatal),
      .retire_full_i(retire_full),
      .retired_count_i(retired_count),
      .retired_way_i(retired_way),
      .mode_o(mode),
      .mode_write_o(mode_write),
      .data_inject_o(data_inject),
      .tag_inject_o(tag_inject),
      .err_irq_o(err_irq)
  );

  ewh_age_fair u_age_fair (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .time_i(time_now),
      .mode_i(mode),
      .tx_begin_i(tx_begin),
      .tx_commit_i(tx_commit),
      .tx_abort_i(tx_abort),
      .tx_abort_cause_i(tx_cause),
      .tx_ack_abandon_i(tx_abandon),
      .tx_age_o(tx_age),
      .consecutive_aborts_o(consecutive_aborts),
      .refuse_query_i(query),
      .refuse_allowed_o(allowed),
      .refuse_take_i   (take),
      .snoop_refused_by_i(snoop_refused_by),
      .refuse_release_i(release_req)
  );

  // bookkeeping
  int passed = 0;
  int failed = 0;
  int test_errors;
  string test_name;
  int mode_write_count = 0;

  always @(posedge clk) begin
    if (rst_n && mode_write) begin
      mode_write_count <= mode_write_count + 1;
    end
  end

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic check(bit condition, string message);
    if (!condition) begin
      test_errors++;
      if (test_errors <= 10) begin
        $display("  %s: %s (cycle %0d)", test_name, message, cycle);
      end
    end
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // reference state of the register map and the age unit
  logic [3:0] model_control;
  logic [2:0] model_backoff_limit;
  logic [7:0] model_fallback_run;
  logic [15:0] model_hold_cap;
  logic [31:0] model_held_begins[Threads];
  logic [31:0] model_held_cycles[Threads];
  logic [10:0] model_budget;
  logic [15:0] model_way_mask;
  logic [31:0] model_counter[Threads][CounterKinds];
  int unsigned model_run[Threads];
  timestamp_t model_stamp[Threads];
  bit model_keep[Threads];
  bit model_stamp_known[Threads];
  logic [4:0] model_err_status;
  logic [4:0] model_irq_enable;
  logic [31:0] model_log;
  logic [33:0] model_log_line;
  logic [31:0] model_err_counter[ErrCounterKinds];
  logic [22:0] model_inject;

  // The testbench plays the retired-way table: entries below the count are filled, and the
  // rest carry a set and way with VALID clear, which must read as zero.
  int unsigned model_retired;
  set_t model_retired_set[TableEntries];
  way_t model_retired_way[TableEntries];

  always_comb begin
    retired_count = 4'(model_retired);
    for (int entry = 0; entry < TableEntries; entry++) begin
      retired_way[entry].valid = entry < model_retired;
      retired_way[entry].set = model_retired_set[entry];
      retired_way[entry].way = model_retired_way[entry];
    end
  end

  typedef struct {
    bit valid;
    core_id_t core;
    thread_t thread;
    line_addr_t line;
    bit [Threads-1:0] holders;
    longint unsigned first;
  } tracker_entry_t;

  tracker_entry_t model_tracker[TrackerSize];

  task automatic model_reset();
    model_control = '0;
    model_budget = 11'd256;
    model_way_mask = 16'hFFFF;
    model_backoff_limit = 3'd4;
    model_fallback_run = 8'd16;
    model_hold_cap = 16'd512;
    for (int thread = 0; thread < Threads; thread++) begin
      model_held_begins[thread] = '0;
      model_held_cycles[thread] = '0;
      for (int kind = 0; kind < CounterKinds; kind++) begin
        model_counter[thread][kind] = '0;
      end
      model_run[thread] = 0;
      model_keep[thread] = 0;
      model_stamp_known[thread] = 0;
    end
    for (int entry = 0; entry < TrackerSize; entry++) begin
      model_tracker[entry].valid = 0;
    end
    model_err_status = '0;
    model_irq_enable = '0;
    model_log = '0;
    model_log_line = '0;
    model_inject = '0;
    model_retired = 0;
    for (int entry = 0; entry < TableEntries; entry++) begin
      model_retired_set[entry] = set_t'($urandom());
      model_retired_way[entry] = way_t'($urandom());
    end
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      model_err_counter[kind] = '0;
    end
  endtask

  function automatic bit err_writable(logic [11:0] offset);
    return offset inside {OffsetErrStatus, OffsetErrIrqEnable, OffsetErrLog, OffsetErrInject};
  endfunction

  function automatic logic [11:0] retired_way_offset(int entry);
    return OffsetRetiredWayBase + 12'(4 * entry);
  endfunction

  function automatic bit mapped(logic [11:0] offset);
    if (offset inside {OffsetId, OffsetVersion, OffsetControl, OffsetBudget, OffsetWayMask,
                       OffsetStatus, OffsetAbortRun, OffsetPredictor, OffsetHoldCap,
                       OffsetErrLogLine, OffsetErrLogLineHi, OffsetRetiredCount}) begin
      return 1;
    end
    for (int entry = 0; entry < TableEntries; entry++) begin
      if (offset == retired_way_offset(entry)) begin
        return 1;
      end
    end
    if (err_writable(offset)) begin
      return 1;
    end
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      if (offset == ErrCounterOffsets[kind]) begin
        return 1;
      end
    end
    for (int thread = 0; thread < Threads; thread++) begin
      if (offset == held_begins_offset(thread) || offset == held_cycles_offset(thread)) begin
        return 1;
      end
      for (int kind = 0; kind < CounterKinds; kind++) begin
        if (offset == counter_offset(thread, counter_kind_e'(kind))) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  function automatic bit writable(logic [11:0] offset);
    return offset inside {OffsetControl, OffsetBudget, OffsetWayMask, OffsetPredictor,
                          OffsetHoldCap};
  endfunction

  function automatic logic [31:0] model_status();
    logic [31:0] value;
    value = '0;
    for (int thread = 0; thread < Threads; thread++) begin
      value[16*thread+:3] = tx_state[thread].depth;
      value[16*thread+3] = tx_state[thread].active;
      value[16*thread+4] = tx_state[thread].aborted;
      value[16*thread+5] = tx_state[thread].draining;
      value[16*thread+8+:8] = retry_run[thread];
    end
    return value;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] offset);
    case (offset)
      OffsetId: return IdValue;
      OffsetVersion: return VersionValue;
      OffsetControl: return {28'd0, model_control};
      OffsetPredictor: return {16'd0, model_fallback_run, 5'd0, model_backoff_limit};
      OffsetHoldCap: return {16'd0, model_hold_cap};
      OffsetBudget: return {21'd0, model_budget};
      OffsetWayMask: return {16'd0, model_way_mask};
      OffsetStatus: return model_status();
      OffsetAbortRun: return {16'(model_run[1]), 16'(model_run[0])};
      OffsetErrStatus: return {27'd0, model_err_status};
      OffsetErrIrqEnable: return {27'd0, model_irq_enable};
      OffsetErrLog: return model_log;
      OffsetErrLogLine: return model_log_line[31:0];
      OffsetErrLogLineHi: return {30'd0, model_log_line[33:32]};
      OffsetErrInject: return {9'd0, model_inject};
      OffsetRetiredCount: return 32'(model_retired);
      default: begin
        for (int entry = 0; entry < TableEntries; entry++) begin
          if (offset == retired_way_offset(entry)) begin
            return (entry < model_retired) ?
                {1'b1, 20'd0, 3'(model_retired_way[entry]), 1'b0, 7'(model_retired_set[entry])} :
                32'd0;
          end
        end
        for (int kind = 0; kind < ErrCounterKinds; kind++) begin
          if (offset == ErrCounterOffsets[kind]) begin
            return model_err_counter[kind];
          end
        end
        for (int thread = 0; thread < Threads; thread++) begin
          if (offset == held_begins_offset(thread)) begin
            return model_held_begins[thread];
          end
          if (offset == held_cycles_offset(thread)) begin
            return model_held_cycles[thread];
          end
          for (int kind = 0; kind < CounterKinds; kind++) begin
            if (offset == counter_offset(thread, counter_kind_e'(kind))) begin
              return model_counter[thread][kind];
            end
          end
        end
        return '0;
      end
    endcase
  endfunction

  function automatic bit any_active();
    return tx_state[0].active || tx_state[1].active;
  endfunction

  function automatic bit inject_error(logic [31:0] data);
    int unsigned width;
    width = data[1] ? TagCode : DataCode;
    return (int'(data[14:8]) >= width) || (data[2] && int'(data[22:16]) >= width);
  endfunction

  function automatic bit write_error(logic [11:0] offset, logic [31:0] data);
    if (err_writable(offset)) begin
      return offset == OffsetErrInject && inject_error(data);
    end
    if (!mapped(offset) || !writable(offset) || any_active()) begin
      return 1;
    end
    if (offset == OffsetBudget && (data[10:0] < 11'd16 || data[10:0] > 11'd1024)) begin
      return 1;
    end
    if (offset == OffsetWayMask && (data[7:0] == '0 || data[15:8] == '0)) begin
      return 1;
    end
    if (offset == OffsetPredictor && (data[2:0] < 3'd1 || data[2:0] > 3'd6 || data[15:8] == '0))
    begin
      return 1;
    end
    return 0;
  endfunction

  // APB transfers: setup phase, then access phase
  task automatic apb_access(input bit write, input logic [11:0] offset, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error, output logic pulse);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = offset;
    pwdata = data;
    #1;
    check(!pslverr, "PSLVERR in the setup phase");
    check(!mode_write, "mode write in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready, "PREADY low in the access phase");
    read_data = prdata;
    error = pslverr;
    pulse = mode_write;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    #1;
    check(!mode_write, "mode write after the access phase");
  endtask

  task automatic apb_read_run(logic [11:0] offset);
    logic [31:0] value;
    logic error;
    logic pulse;
    apb_access(1'b0, offset, 32'hDEAD_BEEF, value, error, pulse);
    check(!pulse, $sformatf("mode write on a read of 0x%03h", offset));
    if (mapped(offset)) begin
      check(!error, $sformatf("PSLVERR on a read of 0x%03h", offset));
      check(value == model_read(offset), $sformatf(
            "read 0x%03h: got 0x%08h, expected 0x%08h", offset, value, model_read(offset)));
    end else begin
      check(error, $sformatf("no PSLVERR on a read of unmapped 0x%03h", offset));
      check(value == '0, $sformatf("read of unmapped 0x%03h returned 0x%08h", offset, value));
    end
  endtask

  task automatic apb_write_run(logic [11:0] offset, logic [31:0] data);
    logic [31:0] value;
    logic error;
    logic pulse;
    bit expect_error;
    mode_cfg_t mode_before;
    expect_error = write_error(offset, data);
    mode_before  = mode;
    apb_access(1'b1, offset, data, value, error, pulse);
    check(error == expect_error, $sformatf(
          "write 0x%08h to 0x%03h: PSLVERR %0d, expected %0d", data, offset, error, expect_error));
    check(pulse == (!expect_error && writable(offset)), $sformatf(
          "write 0x%08h to 0x%03h: mode write %0d", data, offset, pulse));
    if (!expect_error && err_writable(offset)) begin
      case (offset)
        OffsetErrStatus: model_err_status &= ~data[4:0];
        OffsetErrIrqEnable: model_irq_enable = data[4:0];
        OffsetErrLog: model_log[31] = model_log[31] && !data[31];
        default: model_inject = {data[22:16], 1'b0, data[14:8], 5'd0, data[2:0]};
      endcase
    end else if (!expect_error) begin
      case (offset)
        OffsetControl: model_control = data[3:0];
        OffsetBudget: model_budget = data[10:0];
        OffsetPredictor: begin
          model_backoff_limit = data[2:0];
          model_fallback_run  = data[15:8];
        end
        OffsetHoldCap: model_hold_cap = data[15:0];
        default: model_way_mask = data[15:0];
      endcase
    end else begin
      check(mode == mode_before, $sformatf("refused write to 0x%03h changed the mode", offset));
    end
  endtask

  // One process runs every checked access, because Verilator inlines a task into each of its
  // call sites and the checks are called from hundreds of places.
  typedef enum int {
    RequestIdle,
    RequestRead,
    RequestWrite
  } apb_request_e;

  apb_request_e apb_request = RequestIdle;
  logic [11:0] apb_request_offset;
  logic [31:0] apb_request_data;

  initial begin
    forever begin
      wait (apb_request != RequestIdle);
      if (apb_request == RequestRead) begin
        apb_read_run(apb_request_offset);
      end else begin
        apb_write_run(apb_request_offset, apb_request_data);
      end
      apb_request = RequestIdle;
    end
  end

  task automatic apb_read_check(logic [11:0] offset);
    apb_request_offset = offset;
    apb_request = RequestRead;
    wait (apb_request == RequestIdle);
  endtask

  task automatic apb_write_check(logic [11:0] offset, logic [31:0] data);
    apb_request_offset = offset;
    apb_request_data = data;
    apb_request = RequestWrite;
    wait (apb_request == RequestIdle);
  endtask

  task automatic check_mode();
    check(mode.policy == conflict_policy_e'(model_control[0]), "mode policy");
    check(mode.capacity == capacity_mode_e'(model_control[1]), "mode capacity");
    check(mode.overflow == overflow_mode_e'(model_control[2]), "mode overflow");
    check(mode.budget == model_budget, "mode budget");
    check(mode.way_mask[0] == model_way_mask[7:0], "mode way mask of thread 0");
    check(mode.way_mask[1] == model_way_mask[15:8], "mode way mask of thread 1");
    check(mode.predictor == model_control[3], "mode predictor");
    check(mode.backoff_limit == model_backoff_limit, "mode back-off limit");
    check(mode.fallback_run == model_fallback_run, "mode fall-back threshold");
    check(mode.hold_cap == model_hold_cap, "mode hold cap");
  endtask

  task automatic read_check_list(logic [11:0] offsets[$]);
    foreach (offsets[index]) begin
      apb_read_check(offsets[index]);
    end
  endtask

  task automatic check_all_registers();
    logic [11:0] offsets[$] = '{
        OffsetId,
        OffsetVersion,
        OffsetControl,
        OffsetBudget,
        OffsetWayMask,
        OffsetStatus,
        OffsetAbortRun,
        OffsetPredictor,
        OffsetHoldCap,
        OffsetErrStatus,
        OffsetErrIrqEnable,
        OffsetErrLog,
        OffsetErrLogLine,
        OffsetErrLogLineHi,
        OffsetErrInject,
        OffsetRetiredCount
    };
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      offsets.push_back(ErrCounterOffsets[kind]);
    end
    for (int entry = 0; entry < TableEntries; entry++) begin
      offsets.push_back(retired_way_offset(entry));
    end
    for (int thread = 0; thread < Threads; thread++) begin
      offsets.push_back(held_begins_offset(thread));
      offsets.push_back(held_cycles_offset(thread));
      for (int kind = 0; kind < CounterKinds; kind++) begin
        offsets.push_back(counter_offset(thread, counter_kind_e'(kind)));
      end
    end
    read_check_list(offsets);
  endtask

  // transaction events, applied in one cycle
  task automatic tx_event(logic [Threads-1:0] begins, logic [Threads-1:0] commits,
                          logic [Threads-1:0] aborts, abort_cause_e cause0, abort_cause_e cause1);
    tx_begin = begins;
    tx_commit = commits;
    tx_abort = aborts;
    tx_cause[0] = cause0;
    tx_cause[1] = cause1;
    for (int thread = 0; thread < Threads; thread++) begin
      if (begins[thread] && !model_keep[thread]) begin
        model_stamp[thread] = time_now;
        model_stamp_known[thread] = 1;
      end
      if (commits[thread]) begin
        model_counter[thread][KindCommit]++;
        model_run[thread]  = 0;
        model_keep[thread] = 0;
      end
      if (aborts[thread]) begin
        model_counter[thread][kind_of(tx_cause[thread])]++;
        if (model_run[thread] < 16'hFFFF) begin
          model_run[thread]++;
        end
        model_keep[thread] = tx_cause[thread] == CauseConflict;
      end
    end
    model_tracker_commit(commits);
    @(negedge clk);
    tx_begin  = '0;
    tx_commit = '0;
    tx_abort  = '0;
    tx_cause  = '{default: CauseNone};
  endtask

  // ACK of an aborted transaction, with or without the abandon flag
  task automatic ack_event(logic [Threads-1:0] abandons);
    tx_abandon = abandons;
    for (int thread = 0; thread < Threads; thread++) begin
      if (abandons[thread]) begin
        model_keep[thread] = 0;
      end
    end
    @(negedge clk);
    tx_abandon = '0;
  endtask

  task automatic check_ages();
    for (int thread = 0; thread < Threads; thread++) begin
      check(tx_age[thread].core == CoreId, $sformatf("age core of thread %0d", thread));
      check(tx_age[thread].thread == thread_t'(thread), $sformatf("age thread of %0d", thread));
      if (model_stamp_known[thread]) begin
        check(tx_age[thread].timestamp == model_stamp[thread], $sformatf(
              "timestamp of thread %0d: got %0h, expected %0h",
              thread,
              tx_age[thread].timestamp,
              model_stamp[thread]
              ));
      end
      check(consecutive_aborts[thread] == 16'(model_run[thread]), $sformatf(
            "consecutive aborts of thread %0d: got %0d, expected %0d",
            thread,
            consecutive_aborts[thread],
            model_run[thread]
            ));
    end
  endtask

  // refusal tracker reference
  function automatic refuse_query_t make_query(bit valid, core_id_t core, thread_t thread,
                                               line_addr_t line, thread_t holder);
    refuse_query_t value;
    value.valid = valid;
    value.requester.timestamp = timestamp_t'($urandom()) << 8;
    value.requester.core = core;
    value.requester.thread = thread;
    value.line = line;
    value.holder = holder;
    return value;
  endfunction

  function automatic int model_find(refuse_query_t request);
    for (int entry = 0; entry < TrackerSize; entry++) begin
      if (model_tracker[entry].valid && model_tracker[entry].core == request.requester.core &&
          model_tracker[entry].thread == request.requester.thread &&
          model_tracker[entry].line == request.line) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic int model_free_count();
    int count;
    count = 0;
    for (int entry = 0; entry < TrackerSize; entry++) begin
      if (!model_tracker[entry].valid) begin
        count++;
      end
    end
    return count;
  endfunction

  // one query in a cycle: the answer, with the tracker updated as a refusal would
  function automatic bit model_query(refuse_query_t request);
    int entry;
    if (!request.valid) begin
      return 0;
    end
    entry = model_find(request);
    if (entry >= 0) begin
      if (cycle - model_tracker[entry].first < longint'(model_budget)) begin
        model_tracker[entry].holders[request.holder] = 1;
        return 1;
      end
      return 0;
    end
    for (int free = 0; free < TrackerSize; free++) begin
      if (!model_tracker[free].valid) begin
        model_tracker[free].valid = 1;
        model_tracker[free].core = request.requester.core;
        model_tracker[free].thread = request.requester.thread;
        model_tracker[free].line = request.line;
        model_tracker[free].holders = '0;
        model_tracker[free].holders[request.holder] = 1;
        model_tracker[free].first = cycle;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void model_release(refuse_query_t request);
    int entry;
    if (request.valid) begin
      entry = model_find(request);
      if (entry >= 0) begin
        model_tracker[entry].valid = 0;
      end
    end
  endfunction

  function automatic void model_tracker_commit(logic [Threads-1:0] commits);
    for (int entry = 0; entry < TrackerSize; entry++) begin
      model_tracker[entry].holders &= ~commits;
      if (model_tracker[entry].holders == '0) begin
        model_tracker[entry].valid = 0;
      end
    end
  endfunction

  task automatic idle_tracker();
    query = '0;
    release_req = '0;
    take = '0;
  endtask

  // a take is held for the current cycle only
  task automatic take_now(logic [Ports-1:0] ports);
    take = ports;
    fork
      begin
        @(posedge clk);
        #1;
        take = '0;
      end
    join_none
  endtask

  // one query on the first local port in the current cycle, answered and taken in the next one
  task automatic query_check(refuse_query_t request, string what);
    bit expect_allowed;
    query = '0;
    query[LocalPort] = request;
    @(negedge clk);
    query = '0;
    expect_allowed = model_query(request);
    check(allowed[LocalPort] == expect_allowed, $sformatf(
          "%s: allowed %0d, expected %0d", what, allowed[LocalPort], expect_allowed));
    check((allowed & ~(Ports'(1) << LocalPort)) == '0, $sformatf("%s: answer on an idle port", what
          ));
    take_now(Ports'(allowed[LocalPort]) << LocalPort);
  endtask

  task automatic release_now(refuse_query_t request, int port);
    release_req = '0;
    release_req[port] = request;
    model_release(request);
    @(negedge clk);
    release_req = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    #1;
    check(!pready, "PREADY high in reset");
    check(!pslverr, "PSLVERR high in reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    #1;
    check(!pready, "PREADY high in the cycle reset ends");
    @(negedge clk);
  endtask

  // tests

  task automatic test_reset_values();
    begin_test("reset_values");
    check_all_registers();
    check_mode();
    check_ages();
    end_test();
  endtask

  task automatic test_map_sweep();
    logic [31:0] value;
    logic error;
    logic pulse;
    begin_test("map_sweep");
    for (int offset = 0; offset < 4096; offset += 4) begin
      apb_read_check(12'(offset));
    end
    for (int offset = 1; offset < 256; offset++) begin
      if (offset % 4 != 0) begin
        apb_read_check(12'(offset));
      end
    end
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (!writable(12'(offset)) && !err_writable(12'(offset))) begin
        apb_access(1'b1, 12'(offset), 32'hFFFF_FFFF, value, error, pulse);
        check(error, $sformatf("no PSLVERR on a write to 0x%03h", offset));
        check(!pulse, $sformatf("mode write on a write to 0x%03h", offset));
      end
    end
    for (int offset = 8; offset < 20; offset++) begin
      if (offset % 4 != 0) begin
        apb_access(1'b1, 12'(offset), 32'h0000_0101, value, error, pulse);
        check(error, $sformatf("no PSLVERR on a misaligned write to 0x%03h", offset));
      end
    end
    check_all_registers();
    check_mode();
    end_test();
  endtask

  task automatic test_control();
    begin_test("control");
    for (int value = 0; value < 16; value++) begin
      apb_write_check(OffsetControl, (32'($urandom()) & ~32'hF) | 32'(value));
      check_mode();
      apb_read_check(OffsetControl);
    end
    apb_write_check(OffsetControl, 32'hFFFF_FFF8);
    check_mode();
    apb_read_check(OffsetControl);
    end_test();
  endtask

  task automatic test_budget();
    logic [31:0] values[$] = '{
        32'd256,
        32'd15,
        32'd16,
        32'd0,
        32'd1024,
        32'd1025,
        32'd2047,
        32'd100,
        32'hFFFF_F810,
        32'h0000_0800,
        32'h0001_0400,
        32'd17,
        32'd1023,
        32'h0000_07FF
    };
    begin_test("budget");
    foreach (values[index]) begin
      apb_write_check(OffsetBudget, values[index]);
      check_mode();
      apb_read_check(OffsetBudget);
    end
    end_test();
  endtask

  task automatic test_way_mask();
    logic [31:0] values[$] = '{
        32'h0000_0F0F,
        32'h0000_FF00,
        32'h0000_00FF,
        32'h0000_0000,
        32'h0000_0180,
        32'hFFFF_0000,
        32'h1234_0101,
        32'h0000_8001,
        32'hFFFF_FFFF,
        32'h0001_0000
    };
    begin_test("way_mask");
    foreach (values[index]) begin
      apb_write_check(OffsetWayMask, values[index]);
      check_mode();
      apb_read_check(OffsetWayMask);
    end
    end_test();
  endtask

  task automatic test_write_while_active();
    begin_test("write_while_active");
    apb_write_check(OffsetBudget, 32'd512);
    for (int thread = 0; thread < Threads; thread++) begin
      tx_state = '0;
      tx_state[thread].active = 1'b1;
      tx_state[thread].depth = 3'd1;
      apb_write_check(OffsetControl, 32'd7);
      apb_write_check(OffsetBudget, 32'd64);
      apb_write_check(OffsetWayMask, 32'h0000_0303);
      apb_write_check(OffsetPredictor, 32'h0000_0403);
      apb_write_check(OffsetHoldCap, 32'd77);
      check_mode();
    end
    tx_state = '0;
    tx_state[0].aborted = 1'b1;
    tx_state[1].draining = 1'b1;
    apb_write_check(OffsetBudget, 32'd64);
    apb_write_check(OffsetControl, 32'd8);
    apb_write_check(OffsetPredictor, 32'h0000_0403);
    apb_write_check(OffsetHoldCap, 32'd77);
    check_mode();
    apb_write_check(OffsetPredictor, 32'h0000_1004);
    apb_write_check(OffsetHoldCap, 32'd512);
    tx_state = '0;
    apb_write_check(OffsetControl, 32'd0);
    apb_write_check(OffsetWayMask, 32'h0000_FFFF);
    check_all_registers();
    end_test();
  endtask

  task automatic test_predictor();
    logic [31:0] values[$] = '{
        32'h0000_1005,
        32'h0000_1000,
        32'h0000_1001,
        32'h0000_0102,
        32'h0000_FF06,
        32'h0000_0107,
        32'h0000_0006,
        32'h0000_0003,
        32'hFFFF_FF04,
        32'h0001_0005,
        32'h0000_00F4,
        32'h0000_08FC,
        32'h0000_1005
    };
    begin_test("predictor");
    foreach (values[index]) begin
      apb_write_check(OffsetPredictor, values[index]);
      check_mode();
      apb_read_check(OffsetPredictor);
    end
    for (int value = 0; value < 8; value++) begin
      apb_write_check(OffsetPredictor, {
                      16'($urandom()), 8'($urandom_range(0, 3)), 5'($urandom()), 3'(value)});
      check_mode();
    end
    apb_write_check(OffsetPredictor, 32'h0000_1004);
    end_test();
  endtask

  task automatic test_hold_cap();
    logic [31:0] values[$] = '{32'd0, 32'd1, 32'd65535, 32'h0001_0000, 32'hFFFF_0010, 32'd4096};
    begin_test("hold_cap");
    foreach (values[index]) begin
      apb_write_check(OffsetHoldCap, values[index]);
      check_mode();
      apb_read_check(OffsetHoldCap);
    end
    end_test();
  endtask

  task automatic test_held_counters();
    begin_test("held_counters");
    repeat (2000) begin
      for (int thread = 0; thread < Threads; thread++) begin
        held_cycle[thread] = $urandom_range(0, 2) == 0;
        held_begin[thread] = held_cycle[thread] && $urandom_range(0, 3) == 0;
        if (held_cycle[thread]) begin
          model_held_cycles[thread]++;
        end
        if (held_begin[thread]) begin
          model_held_begins[thread]++;
        end
      end
      @(negedge clk);
    end
    held_cycle = '0;
    held_begin = '0;
    check(model_held_cycles[0] != 0 && model_held_begins[1] != 0, "no held event was driven");
    check_all_registers();
    end_test();
  endtask

  task automatic test_setup_only();
    int count_before;
    begin_test("setup_phase_only");
    count_before = mode_write_count;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = OffsetBudget;
    pwdata = 32'd99;
    repeat (3) begin
      #1;
      check(!pslverr, "PSLVERR without PENABLE");
      @(negedge clk);
    end
    psel   = 1'b0;
    pwrite = 1'b0;
    #1;
    check(mode_write_count == count_before, "mode write without an access phase");
    check_all_registers();
    end_test();
  endtask

  task automatic test_status();
    begin_test("status");
    repeat (40) begin
      for (int thread = 0; thread < Threads; thread++) begin
        tx_state[thread] = '0;
        tx_state[thread].depth = 3'($urandom());
        case ($urandom_range(
            0, 3
        ))
          0: tx_state[thread].active = 1'b1;
          1: tx_state[thread].aborted = 1'b1;
          2: tx_state[thread].draining = 1'b1;
          default: ;
        endcase
        tx_state[thread].epoch = 3'($urandom());
        retry_run[thread] = 8'($urandom());
      end
      apb_read_check(OffsetStatus);
    end
    tx_state  = '0;
    retry_run = '0;
    end_test();
  endtask

  task automatic test_counters();
    abort_cause_e causes[7] = '{
        CauseConflict,
        CauseCapacity,
        CauseExplicit,
        CauseInterrupt,
        CauseNesting,
        CauseDisallowed,
        CauseError
    };
    begin_test("counters");
    repeat (400) begin
      logic [Threads-1:0] commits;
      logic [Threads-1:0] aborts;
      abort_cause_e cause[Threads];
      for (int thread = 0; thread < Threads; thread++) begin
        commits[thread] = 1'b0;
        aborts[thread]  = 1'b0;
        cause[thread]   = CauseNone;
        case ($urandom_range(
            0, 3
        ))
          0: commits[thread] = 1'b1;
          1: begin
            aborts[thread] = 1'b1;
            cause[thread]  = causes[$urandom_range(0, 6)];
          end
          default: ;
        endcase
      end
      tx_event('0, commits, aborts, cause[0], cause[1]);
      #1;
      check_ages();
    end
    check_all_registers();
    end_test();
  endtask

  task automatic test_abort_run_saturation();
    begin_test("abort_run_saturation");
    tx_event('0, 2'b11, '0, CauseNone, CauseNone);
    for (int count = 0; count < 65540; count++) begin
      tx_event('0, '0, 2'b01, CauseInterrupt, CauseNone);
    end
    #1;
    check_ages();
    apb_read_check(OffsetAbortRun);
    apb_read_check(counter_offset(0, KindInterrupt));
    tx_event('0, '0, 2'b10, CauseNone, CauseCapacity);
    tx_event('0, 2'b01, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    apb_read_check(OffsetAbortRun);
    end_test();
  endtask

  task automatic test_timestamps();
    begin_test("timestamps");

    // fresh at the first begin, across the wrap of the time base
    set_time(48'hFFFF_FFFF_FFF0);
    @(negedge clk);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();

    // kept across a conflict abort, also over several
    repeat (20) @(negedge clk);
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    repeat (5) @(negedge clk);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();

    // fresh after every other cause
    for (int cause = CauseCapacity; cause <= CauseError; cause++) begin
      tx_event('0, '0, 2'b01, abort_cause_e'(cause), CauseNone);
      repeat (3) @(negedge clk);
      tx_event(2'b01, '0, '0, CauseNone, CauseNone);
      #1;
      check_ages();
      tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
      repeat (3) @(negedge clk);
      tx_event(2'b01, '0, '0, CauseNone, CauseNone);
      #1;
      check_ages();
    end

    // a conflict abort followed by a capacity abort loses the kept stamp
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    tx_event('0, '0, 2'b01, CauseCapacity, CauseNone);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();

    // and so does an error abort
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    repeat (6) @(negedge clk);
    tx_event('0, '0, 2'b01, CauseError, CauseNone);
    repeat (2) @(negedge clk);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();

    // fresh after a commit
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    tx_event('0, 2'b01, '0, CauseNone, CauseNone);
    repeat (7) @(negedge clk);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();

    // an abandoning ACK after a conflict abort makes the next BEGIN fresh, a plain ACK does not
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    repeat (4) @(negedge clk);
    ack_event(2'b00);
    repeat (4) @(negedge clk);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    repeat (4) @(negedge clk);
    ack_event(2'b01);
    repeat (4) @(negedge clk);
    tx_event(2'b01, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    tx_event('0, '0, 2'b11, CauseConflict, CauseConflict);
    ack_event(2'b10);
    repeat (3) @(negedge clk);
    tx_event(2'b11, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();

    // threads are independent
    tx_event('0, '0, 2'b10, CauseNone, CauseConflict);
    tx_event(2'b11, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    tx_event('0, '0, 2'b11, CauseConflict, CauseExplicit);
    repeat (2) @(negedge clk);
    tx_event(2'b11, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    end_test();
  endtask

  task automatic test_reset_forgets();
    begin_test("reset_forgets");
    apb_write_check(OffsetControl, 32'd5);
    apb_write_check(OffsetBudget, 32'd16);
    apb_write_check(OffsetWayMask, 32'h0000_0F0F);
    tx_event(2'b11, '0, '0, CauseNone, CauseNone);
    tx_event('0, '0, 2'b11, CauseConflict, CauseConflict);
    tx_event('0, '0, 2'b01, CauseExplicit, CauseNone);
    idle_tracker();
    query_check(make_query(1, 6'h01, 1'b0, 34'h1, 1'b0), "first refusal before reset");
    repeat (20) @(negedge clk);
    query_check(make_query(1, 6'h01, 1'b0, 34'h1, 1'b0), "budget spent before reset");
    do_reset();
    query_check(make_query(1, 6'h01, 1'b0, 34'h1, 1'b0), "first refusal after reset");
    check_all_registers();
    check_mode();
    tx_event(2'b11, '0, '0, CauseNone, CauseNone);
    #1;
    check_ages();
    end_test();
  endtask

  task automatic test_tracker_budget();
    refuse_query_t request;
    begin_test("tracker_budget");
    apb_write_check(OffsetBudget, 32'd16);
    idle_tracker();
    request = make_query(1, 6'h05, 1'b1, 34'h12345, 1'b0);
    for (int step = 0; step < 20; step++) begin
      request.requester.timestamp = timestamp_t'($urandom());
      query_check(request, $sformatf("refusal %0d of a budget of 16", step));
    end

    // the count goes on when the holder aborts and the holder still refuses
    tx_event('0, '0, 2'b01, CauseConflict, CauseNone);
    query_check(request, "after the holder aborted");

    // the requester's final answer frees the entry
    release_now(request, 2);
    query_check(request, "after the release");
    repeat (14) @(negedge clk);
    query_check(request, "15 cycles after the first refusal");
    query_check(request, "16 cycles after the first refusal");

    // the holder's commit frees the entry
    tx_event('0, 2'b01, '0, CauseNone, CauseNone);
    query_check(request, "after the holder committed");

    // a commit of the other thread does not
    tx_event('0, 2'b10, '0, CauseNone, CauseNone);
    repeat (20) @(negedge clk);
    query_check(request, "after the other thread committed");
    release_now(request, LocalPort);

    // a long wait never brings the budget back
    apb_write_check(OffsetBudget, 32'd1024);
    query_check(request, "first refusal with a budget of 1024");
    repeat (1021) @(negedge clk);
    query_check(request, "1023 cycles after the first refusal");
    query_check(request, "1024 cycles after the first refusal");
    repeat (3000) @(negedge clk);
    query_check(request, "4000 cycles after the first refusal");
    release_now(request, 1);
    end_test();
  endtask

  task automatic test_tracker_full();
    refuse_query_t requests[10];
    begin_test("tracker_full");
    apb_write_check(OffsetBudget, 32'd256);
    idle_tracker();
    for (int index = 0; index < 10; index++) begin
      requests[index] = make_query(1, 6'(index), 1'(index), 34'(index * 3), 1'b1);
    end

    // entries are keyed by requester core, thread and line, not by the timestamp
    for (int index = 0; index < 8; index++) begin
      query_check(requests[index], $sformatf("requester %0d", index));
    end
    query_check(requests[8], "requester 8 with the tracker full");
    query_check(requests[3], "requester 3 again");
    requests[9].line = requests[2].line;
    query_check(requests[9], "another requester on a tracked line");
    requests[9] = requests[4];
    requests[9].requester.thread = !requests[4].requester.thread;
    query_check(requests[9], "another thread of a tracked core");

    // no entry frees itself at an abort
    tx_event('0, '0, 2'b10, CauseNone, CauseConflict);
    query_check(requests[8], "requester 8 after the holder aborted");

    release_now(requests[5], 1);
    query_check(requests[8], "requester 8 after a release");
    query_check(requests[5], "requester 5 after its release, tracker full");

    // the holder's commit frees every entry it held
    tx_event('0, 2'b10, '0, CauseNone, CauseNone);
    for (int index = 0; index < 8; index++) begin
      query_check(requests[index], $sformatf("requester %0d after the commit", index));
    end
    tx_event('0, 2'b10, '0, CauseNone, CauseNone);
    end_test();
  endtask

  // several ports in one cycle: a key asked on two ports takes one entry, and new keys get
  // the free entries that are left
  task automatic test_tracker_ports();
    refuse_query_t requests[12];
    logic [Ports-1:0] granted;
    begin_test("tracker_ports");
    idle_tracker();
    for (int index = 0; index < 12; index++) begin
      requests[index] = make_query(1, 6'(10 + index), 1'b0, 34'(1000 + index), 1'b0);
    end

    query = '0;
    query[1] = requests[0];
    query[3] = requests[0];
    query[3].requester.timestamp = 48'h1234;
    @(negedge clk);
    query = '0;
    check(allowed == 4'b1010, $sformatf("one key on two ports: allowed %04b", allowed));
    void'(model_query(requests[0]));
    take_now(allowed);
    for (int index = 1; index < 8; index++) begin
      query_check(requests[index], $sformatf("filling entry %0d", index));
    end
    query_check(requests[8], "tracker full after a shared entry");

    // three new keys with two free entries
    release_now(requests[6], 1);
    release_now(requests[7], 2);
    query = '0;
    query[1] = requests[8];
    query[2] = requests[9];
    query[3] = requests[10];
    @(negedge clk);
    query   = '0;
    granted = allowed;
    check($countones(granted) == 2, $sformatf(
          "three new keys, two free entries: allowed %04b", granted));
    for (int port = 1; port < 4; port++) begin
      if (granted[port]) begin
        void'(model_query(requests[7+port]));
      end
    end
    take_now(granted);
    for (int port = 1; port < 4; port++) begin
      query_check(requests[7+port], $sformatf("key of port %0d in a later cycle", port));
    end

    // a query without valid is never allowed and takes nothing
    query = '0;
    query[1] = requests[11];
    query[1].valid = 1'b0;
    @(negedge clk);
    check(allowed == '0, "answer without a valid query");
    tx_event('0, 2'b01, '0, CauseNone, CauseNone);
    for (int index = 0; index < 8; index++) begin
      query_check(requests[index], $sformatf("entry %0d after the holder committed", index));
    end
    tx_event('0, 2'b01, '0, CauseNone, CauseNone);
    end_test();
  endtask

  task automatic test_tracker_random();
    refuse_query_t keys[12];
    bit pending;
    int pending_pick;
    int pending_port;
    begin_test("tracker_random");
    apb_write_check(OffsetBudget, 32'($urandom_range(16, 40)));
    idle_tracker();
    for (int index = 0; index < 12; index++) begin
      keys[index] = make_query(1, 6'($urandom_range(0, 3)), 1'(index), 34'(index % 5), 1'(index));
    end
    pending = 0;
    repeat (4000) begin
      int pick;
      int port;
      int fresh;
      pick = $urandom_range(0, 11);
      port = $urandom_range(LocalPort, Ports - 1);
      query = '0;
      release_req = '0;
      take = '0;
      tx_commit = '0;
      tx_abort = '0;

      // answer and take for the query of the last cycle
      fresh = -1;
      if (pending) begin
        bit expect_allowed;
        bit known;
        known = model_find(keys[pending_pick]) >= 0;
        expect_allowed = model_query(keys[pending_pick]);
        check(allowed[pending_port] == expect_allowed, $sformatf(
              "key %0d on port %0d: allowed %0d, expected %0d",
              pending_pick,
              pending_port,
              allowed[pending_port],
              expect_allowed
              ));
        take[pending_port] = allowed[pending_port];
        if (expect_allowed && !known) begin
          fresh = model_find(keys[pending_pick]);
        end
      end
      pending = 0;

      case ($urandom_range(
          0, 19
      ))
        0: begin
          // a release meets only entries that were there before this cycle
          release_req[port] = keys[pick];
          if (model_find(keys[pick]) != fresh) begin
            model_release(keys[pick]);
          end
        end
        1: begin
          tx_commit[pick%2] = 1'b1;
          model_tracker_commit(2'b01 << (pick % 2));
          model_counter[pick%2][KindCommit]++;
          model_run[pick%2]  = 0;
          model_keep[pick%2] = 0;
        end
        2: begin
          tx_abort[pick%2] = 1'b1;
          tx_cause[pick%2] = CauseConflict;
          model_counter[pick%2][KindConflict]++;
          model_run[pick%2]++;
          model_keep[pick%2] = 1;
        end
        default: begin
          keys[pick].requester.timestamp = timestamp_t'($urandom());
          query[port] = keys[pick];
          pending = 1;
          pending_pick = pick;
          pending_port = port;
        end
      endcase
      @(negedge clk);
      tx_cause = '{default: CauseNone};
    end
    take = '0;
    query = '0;
    release_req = '0;
    tx_commit = '0;
    tx_abort = '0;
    #1;
    check_ages();
    check_all_registers();
    tx_event('0, 2'b11, '0, CauseNone, CauseNone);
    end_test();
  endtask

  // fatal and retire-full events of one cycle, taken like a report
  task automatic raise_event(bit fatal_event, bit full_event);
    fatal = fatal_event;
    retire_full = full_event;
    if (fatal_event) model_err_status[StatusFatal] = 1'b1;
    if (full_event) model_err_status[StatusRetireFull] = 1'b1;
    @(negedge clk);
    fatal = 1'b0;
    retire_full = 1'b0;
  endtask

  // error reports: reference update of one cycle of reports
  function automatic void model_reports(ecc_report_t reports[EccReporters]);
    int count;
    count = 0;
    for (int index = 0; index < EccReporters; index++) begin
      int kind;
      if (!reports[index].valid) begin
        continue;
      end
      kind = 2 * int'(!reports[index].tag) + int'(reports[index].uncorrectable);
      if (model_err_counter[kind] != CounterLimit) begin
        model_err_counter[kind]++;
      end
      if (reports[index].uncorrectable) begin
        model_err_status[StatusUncorrected] = 1'b1;
      end else begin
        model_err_status[StatusCorrected] = 1'b1;
      end
      if (model_log[31] || count > 0) begin
        model_err_status[StatusLogOverflow] = 1'b1;
      end else begin
        model_log = '0;
        model_log[31] = 1'b1;
        model_log[0] = reports[index].tag;
        model_log[2:1] = reports[index].tag ? reports[index].copy : 2'd0;
        model_log[3] = reports[index].uncorrectable;
        model_log[4] = reports[index].line_known;
        model_log[11:5] = 7'(reports[index].set);
        model_log[14:12] = reports[index].way;
        model_log[17:15] = reports[index].tag ? 3'd0 : reports[index].word;
        model_log[25:18] = reports[index].tag ? {1'b0, reports[index].syndrome[6:0]} :
            reports[index].syndrome;
        model_log_line = reports[index].line_known ? 34'(reports[index].line) : '0;
      end
      count++;
    end
  endfunction

  function automatic ecc_report_t random_report(bit uncorrectable, bit tag);
    ecc_report_t report;
    report = ecc_report_t'({$urandom(), $urandom(), $urandom()});
    report.valid = 1'b1;
    report.tag = tag;
    report.uncorrectable = uncorrectable;
    report.copy = tag_copy_e'($urandom_range(0, 2));
    return report;
  endfunction

  // one cycle of reports, driven from a falling edge
  task automatic raise(ecc_report_t reports[EccReporters]);
    for (int index = 0; index < EccReporters; index++) begin
      ecc_report[index] = reports[index];
    end
    model_reports(reports);
    @(negedge clk);
    ecc_report = '0;
  endtask

  task automatic raise_one(int index, ecc_report_t report);
    ecc_report_t reports[EccReporters];
    foreach (reports[slot]) reports[slot] = '0;
    reports[index] = report;
    raise(reports);
  endtask

  // the interrupt follows the status and enables a cycle after both are in their registers
  task automatic check_irq(string what);
    repeat (3) @(negedge clk);
    check(err_irq == ((model_err_status & model_irq_enable) != '0), $sformatf(
          "%s: interrupt %0d, status 0x%02h, enable 0x%02h",
          what,
          err_irq,
          model_err_status,
          model_irq_enable
          ));
  endtask

  task automatic check_error_registers();
    logic [11:0] offsets[$] = '{
        OffsetErrStatus,
        OffsetErrLog,
        OffsetErrLogLine,
        OffsetErrLogLineHi,
        OffsetErrTagCorrected,
        OffsetErrTagUncorrected,
        OffsetErrDataCorrected,
        OffsetErrDataUncorrected
    };
    repeat (2) @(negedge clk);
    read_check_list(offsets);
  endtask

  task automatic clear_errors();
    apb_write_check(OffsetErrStatus, 32'h0000_001F);
    apb_write_check(OffsetErrLog, 32'h8000_0000);
  endtask

  // each kind counted apart, from every reporter index
  task automatic test_error_counters();
    begin_test("error_counters");
    for (int index = 0; index < EccReporters; index++) begin
      for (int kind = 0; kind < ErrCounterKinds; kind++) begin
        raise_one(index, random_report(kind[0], kind < 2));
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
    end
    check_error_registers();
    check(model_err_counter[0] == EccReporters && model_err_counter[3] == EccReporters,
          "counter reference");
    clear_errors();
    check_error_registers();
    end_test();
  endtask

  // write 1 to clear, enables and the interrupt
  task automatic test_error_status();
    ecc_report_t reports[EccReporters];
    begin_test("error_status");
    check_irq("idle");
    raise_one(ReportFill, random_report(1'b0, 1'b0));
    check_error_registers();
    check_irq("corrected, no enable");
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      apb_write_check(OffsetErrIrqEnable, 32'hFFFF_FFE0 | (32'd1 << bit_index));
      apb_read_check(OffsetErrIrqEnable);
      check_irq($sformatf("enable bit %0d", bit_index));
    end
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0001);
    check_irq("corrected enabled");
    check(err_irq, "no interrupt for an enabled corrected error");

    // a write of zero clears nothing, a one clears its own bit only
    raise_one(ReportLoad1, random_report(1'b1, 1'b1));
    check_error_registers();
    apb_write_check(OffsetErrStatus, 32'h0000_0000);
    apb_read_check(OffsetErrStatus);
    apb_write_check(OffsetErrStatus, 32'hFFFF_FFE1);
    apb_read_check(OffsetErrStatus);
    check_irq("corrected cleared");
    check(!err_irq, "interrupt after the enabled bit was cleared");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_000A);
    check_irq("uncorrected and overflow enabled");
    check(err_irq, "no interrupt for an enabled uncorrected error");
    apb_write_check(OffsetErrStatus, 32'h0000_0002);
    check_irq("uncorrected cleared, overflow set");
    apb_write_check(OffsetErrStatus, 32'h0000_0008);
    check_irq("overflow cleared");
    check(!err_irq, "interrupt with every enabled bit clear");

    // the enable gates the interrupt, not the status
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0000);
    clear_errors();
    foreach (reports[slot]) reports[slot] = '0;
    reports[ReportTag0]  = random_report(1'b0, 1'b1);
    reports[ReportSnoop] = random_report(1'b1, 1'b0);
    raise(reports);
    check_error_registers();
    check_irq("two errors, no enable");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0002);
    check_irq("uncorrected enabled later");
    check(err_irq, "no interrupt once the enable is written");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0000);
    check_irq("enable withdrawn");
    clear_errors();
    check_error_registers();
    end_test();
  endtask

  // A report driven in cycle n is readable from an access phase in cycle n+2 and raises the
  // interrupt in cycle n+3. raise() returns in cycle n+1, and a write task returns in the cycle
  // after its access phase.
  task automatic test_error_timing();
    begin_test("error_timing");
    clear_errors();
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0003);
    repeat (3) @(negedge clk);
    check(!err_irq, "interrupt before the report");
    raise_one(ReportTag0, random_report(1'b0, 1'b1));
    check(!err_irq, "interrupt in cycle n+1");
    apb_read_check(OffsetErrStatus);
    apb_read_check(OffsetErrTagCorrected);
    apb_read_check(OffsetErrLog);
    clear_errors();
    apb_write_check(OffsetErrStatus, 32'h0000_001F);
    @(negedge clk);

    raise_one(ReportFill, random_report(1'b1, 1'b0));
    check(!err_irq, "interrupt in cycle n+1");
    @(negedge clk);
    check(!err_irq, "interrupt in cycle n+2");
    @(negedge clk);
    check(err_irq, "no interrupt in cycle n+3");

    // a write in access cycle m changes the interrupt in cycle m+2
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0001);
    check(err_irq, "interrupt dropped in cycle m+1");
    @(negedge clk);
    check(!err_irq, "interrupt high in cycle m+2 with its enable cleared");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0002);
    check(!err_irq, "interrupt raised in cycle m+1");
    @(negedge clk);
    check(err_irq, "no interrupt in cycle m+2");
    apb_write_check(OffsetErrStatus, 32'h0000_0002);
    check(err_irq, "interrupt dropped in cycle m+1 of the clear");
    @(negedge clk);
    check(!err_irq, "interrupt high in cycle m+2 of the clear");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0000);
    clear_errors();
    end_test();
  endtask

  // the log keeps the first error, the lowest index of a cycle, until VALID is cleared
  task automatic test_error_log();
    ecc_report_t reports[EccReporters];
    begin_test("error_log");
    clear_errors();
    raise_one(ReportDrain, random_report(1'b1, 1'b0));
    check_error_registers();
    check(model_err_status[StatusLogOverflow] == 1'b0, "reference overflow after one error");
    raise_one(ReportLoad0, random_report(1'b0, 1'b1));
    check_error_registers();
    check(model_err_status[StatusLogOverflow] == 1'b1, "reference overflow after two errors");

    // a write without bit 31 leaves the log
    apb_write_check(OffsetErrLog, 32'h7FFF_FFFF);
    check_error_registers();
    clear_errors();
    check_error_registers();

    // several in one cycle: the lowest index is logged and the rest overflow
    for (int trial = 0; trial < 20; trial++) begin
      foreach (reports[slot]) begin
        reports[slot] = ($urandom_range(0, 2) == 0) ?
            random_report(1'($urandom()), 1'($urandom())) : '0;
      end
      raise(reports);
      check_error_registers();
      clear_errors();
    end

    // line unknown reads as zero, tag syndromes use seven bits
    reports[0] = random_report(1'b1, 1'b1);
    reports[0].line_known = 1'b0;
    reports[0].syndrome[7] = 1'b1;
    raise_one(ReportTagControl, reports[0]);
    check_error_registers();
    clear_errors();
    reports[0] = random_report(1'b1, 1'b0);
    reports[0].line_known = 1'b1;
    reports[0].line = 34'h3_8765_4321;
    raise_one(ReportSnoop, reports[0]);
    check_error_registers();
    clear_errors();
    check_error_registers();
    end_test();
  endtask

  // A report raised in cycle n is taken at the end of cycle n+1, together with a write whose
  // access phase is cycle n+1.
  task automatic raise_with_write(logic [11:0] offset, logic [31:0] data, int index,
                                  ecc_report_t report);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = offset;
    pwdata = data;
    ecc_report[index] = report;
    @(negedge clk);
    ecc_report = '0;
    penable = 1'b1;
    #1;
    check(!pslverr, "PSLVERR on a write beside a report");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic test_error_race();
    ecc_report_t reports[EccReporters];
    begin_test("error_race");
    clear_errors();
    foreach (reports[slot]) reports[slot] = '0;

    // a clear of the status bit that the report sets leaves it set
    reports[ReportFill] = random_report(1'b0, 1'b0);
    raise_with_write(OffsetErrStatus, 32'h0000_001F, ReportFill, reports[ReportFill]);
    model_reports(reports);
    check_error_registers();

    // a clear of VALID beside a report logs the report, without overflow
    raise_one(ReportLoad0, random_report(1'b1, 1'b1));
    apb_write_check(OffsetErrStatus, 32'h0000_001F);
    check_error_registers();
    reports[ReportFill] = random_report(1'b1, 1'b0);
    raise_with_write(OffsetErrLog, 32'h8000_0000, ReportFill, reports[ReportFill]);
    model_log[31] = 1'b0;
    model_reports(reports);
    check(model_err_status[StatusLogOverflow] == 1'b0, "reference overflow beside a clear");
    check_error_registers();
    clear_errors();
    check_error_registers();
    end_test();
  endtask

  // Counters stop at their limit, pushed there by forcing the counter flops. A netlist has no
  // such flops, so the case is left out with EWH_GATE.
`ifndef EWH_GATE
  task automatic test_error_saturation();
    ecc_report_t reports[EccReporters];
    begin_test("error_saturation");
    @(negedge clk);
    force u_regs.err_counter_q = {ErrCounterKinds{CounterLimit - 32'd2}};
    @(negedge clk);
    release u_regs.err_counter_q;
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      model_err_counter[kind] = CounterLimit - 32'd2;
    end
    check_error_registers();

    // one report, then a cycle of eight of each kind, then one more
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      raise_one(kind, random_report(kind[0], kind < 2));
    end
    check_error_registers();
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      foreach (reports[slot]) reports[slot] = random_report(kind[0], kind < 2);
      raise(reports);
      raise_one(ReportSnoop, random_report(kind[0], kind < 2));
    end
    check_error_registers();
    for (int kind = 0; kind < ErrCounterKinds; kind++) begin
      check(model_err_counter[kind] == CounterLimit, "reference counter not at its limit");
    end

    // a reset is the only way back
    do_reset();
    check_error_registers();
    end_test();
  endtask
`endif

  task automatic test_error_random();
    ecc_report_t reports[EccReporters];
    begin_test("error_random");
    apb_write_check(OffsetErrIrqEnable, 32'($urandom_range(0, 31)));
    repeat (300) begin
      int burst;
      burst = $urandom_range(1, 4);
      repeat (burst) begin
        foreach (reports[slot]) begin
          reports[slot] = ($urandom_range(0, 3) == 0) ?
              random_report(1'($urandom()), 1'($urandom())) : '0;
        end
        raise(reports);
      end
      case ($urandom_range(
          0, 5
      ))
        0: apb_write_check(OffsetErrStatus, 32'($urandom()));
        1: apb_write_check(OffsetErrLog, 32'($urandom()));
        2: apb_write_check(OffsetErrIrqEnable, 32'($urandom()));
        default: ;
      endcase
      if ($urandom_range(0, 9) == 0) begin
        check_error_registers();
        check_irq("random");
      end
    end
    check_error_registers();
    check_irq("random end");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0000);
    clear_errors();
    end_test();
  endtask

  task automatic check_inject_ports(string what);
    bit armed;
    armed = model_inject[0];
    check(data_inject.valid == (armed && !model_inject[1]), $sformatf("%s: data valid", what));
    check(tag_inject.valid == (armed && model_inject[1]), $sformatf("%s: tag valid", what));
    if (armed) begin
      ecc_inject_t chosen;
      chosen = model_inject[1] ? tag_inject : data_inject;
      check(chosen.tag == model_inject[1], $sformatf("%s: tag field", what));
      check(chosen.two == model_inject[2], $sformatf("%s: two", what));
      check(chosen.first == model_inject[14:8], $sformatf("%s: first bit", what));
      if (model_inject[2]) begin
        check(chosen.second == model_inject[22:16], $sformatf("%s: second bit", what));
      end
    end
  endtask

  task automatic pulse_done(bit tag);
    if (tag) tag_inject_done = 1'b1;
    else data_inject_done = 1'b1;
    if (model_inject[0] && model_inject[1] == tag) begin
      model_inject[0] = 1'b0;
    end
    @(negedge clk);
    tag_inject_done  = 1'b0;
    data_inject_done = 1'b0;
  endtask

  task automatic test_inject();
    logic [31:0] values[$] = '{
        32'h0000_0001,
        32'h0000_4801,
        32'h0000_4901,
        32'h0048_4805,
        32'h0049_4805,
        32'h007F_0001,
        32'h0000_2103,
        32'h0000_2203,
        32'h0000_2303,
        32'h0021_0007,
        32'h0022_0007,
        32'h0000_7F03,
        32'hFF00_0000,
        32'h0000_0000
    };
    begin_test("inject");
    check_inject_ports("reset");
    foreach (values[index]) begin
      apb_write_check(OffsetErrInject, values[index]);
      apb_read_check(OffsetErrInject);
      check_inject_ports($sformatf("after 0x%08h", values[index]));
    end

    // applied by the chosen array only, then cleared
    for (int choice = 0; choice < 2; choice++) begin
      bit tag;
      tag = 1'(choice);
      apb_write_check(OffsetErrInject, {
                      9'd0,
                      7'(tag ? TagCode - 1 : DataCode - 1),
                      1'b0,
                      7'($urandom_range(0, TagCode - 1)),
                      5'd0,
                      2'(choice),
                      1'b1
                      });
      check_inject_ports("armed");
      repeat (3) @(negedge clk);
      pulse_done(!tag);
      apb_read_check(OffsetErrInject);
      check_inject_ports("after the other array's done");
      pulse_done(tag);
      apb_read_check(OffsetErrInject);
      check_inject_ports("after done");
      pulse_done(tag);
      apb_read_check(OffsetErrInject);
    end

    // a write of ARMED low withdraws the request, a refused write changes nothing
    apb_write_check(OffsetErrInject, 32'h0005_0305);
    apb_write_check(OffsetErrInject, 32'h0005_0304);
    apb_read_check(OffsetErrInject);
    check_inject_ports("withdrawn");
    apb_write_check(OffsetErrInject, 32'h0005_0303);
    apb_write_check(OffsetErrInject, 32'h0000_2303);
    apb_write_check(OffsetErrInject, 32'h0000_4901);
    apb_read_check(OffsetErrInject);
    check_inject_ports("refused writes");

    // random fields
    repeat (200) begin
      apb_write_check(OffsetErrInject, 32'($urandom()) & 32'h007F_7F07);
      check_inject_ports("random");
      if ($urandom_range(0, 1) == 0) begin
        pulse_done(1'($urandom()));
        apb_read_check(OffsetErrInject);
        check_inject_ports("random done");
      end
    end
    apb_write_check(OffsetErrInject, 32'h0000_0000);
    end_test();
  endtask

  // the table fills in order, and an entry reads as zero until it is filled
  task automatic test_retired_ways();
    begin_test("retired_ways");
    check_all_registers();
    for (int entry = 0; entry < TableEntries; entry++) begin
      model_retired_set[entry] = set_t'($urandom());
      model_retired_way[entry] = way_t'($urandom());
      model_retired = entry + 1;
      @(negedge clk);
      apb_read_check(OffsetRetiredCount);
      for (int other = 0; other < TableEntries; other++) begin
        apb_read_check(retired_way_offset(other));
      end
    end
    check(model_read(OffsetRetiredCount) == 32'd8, "reference count of a full table");
    check(model_read(retired_way_offset(7))[31], "reference VALID of the last entry");
    apb_write_check(OffsetRetiredCount, 32'h0000_0000);
    apb_write_check(retired_way_offset(3), 32'h0000_0000);
    apb_read_check(12'h0AC);
    apb_read_check(12'h0BC);
    apb_read_check(12'h0E0);
    check_all_registers();
    end_test();
  endtask

  // FATAL and RETIRE_FULL follow the timing, clear and enable rules of the other status bits
  task automatic test_fatal_retire_full();
    begin_test("fatal_retire_full");
    clear_errors();
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0004);
    repeat (3) @(negedge clk);
    check(!err_irq, "interrupt before the event");
    raise_event(1'b1, 1'b0);
    check(!err_irq, "interrupt in cycle n+1");
    apb_read_check(OffsetErrStatus);
    check(err_irq, "no interrupt for an enabled FATAL");
    check(model_err_status == 5'b00100, "reference FATAL alone");
    apb_read_check(OffsetErrLog);
    apb_read_check(OffsetErrTagUncorrected);

    raise_event(1'b0, 1'b1);
    check_error_registers();
    apb_write_check(OffsetErrStatus, 32'h0000_0004);
    apb_read_check(OffsetErrStatus);
    check_irq("FATAL cleared");
    check(!err_irq, "interrupt with FATAL cleared and RETIRE_FULL not enabled");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0010);
    check_irq("RETIRE_FULL enabled");
    check(err_irq, "no interrupt for an enabled RETIRE_FULL");
    apb_write_check(OffsetErrStatus, 32'h0000_0010);
    check_irq("RETIRE_FULL cleared");
    check(!err_irq, "interrupt after RETIRE_FULL was cleared");

    // an event and a clear whose access phase is the next cycle leave the bit set
    fatal = 1'b1;
    retire_full = 1'b1;
    model_err_status[StatusFatal] = 1'b1;
    model_err_status[StatusRetireFull] = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = OffsetErrStatus;
    pwdata = 32'h0000_0014;
    @(negedge clk);
    fatal = 1'b0;
    retire_full = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    apb_read_check(OffsetErrStatus);

    // both in one cycle beside a report
    clear_errors();
    fatal = 1'b1;
    retire_full = 1'b1;
    model_err_status[StatusFatal] = 1'b1;
    model_err_status[StatusRetireFull] = 1'b1;
    raise_one(ReportSnoop, random_report(1'b1, 1'b0));
    fatal = 1'b0;
    retire_full = 1'b0;
    check_error_registers();
    check(model_err_status == 5'b10110, "reference status of both events and a report");
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0000);
    clear_errors();
    check_error_registers();
    end_test();
  endtask

  // the error registers take writes inside transactions, and none is a mode write
  task automatic test_error_while_active();
    int count_before;
    begin_test("error_while_active");
    count_before = mode_write_count;
    tx_state = '0;
    tx_state[1].active = 1'b1;
    tx_state[1].depth = 3'd2;
    raise_one(ReportTag1, random_report(1'b0, 1'b1));
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0001);
    check_irq("inside a transaction");
    check(err_irq, "no interrupt inside a transaction");
    apb_write_check(OffsetErrStatus, 32'h0000_0001);
    apb_write_check(OffsetErrLog, 32'h8000_0000);
    apb_write_check(OffsetErrInject, 32'h0001_0005);
    apb_write_check(OffsetErrInject, 32'h0000_0000);
    apb_write_check(OffsetErrIrqEnable, 32'h0000_0000);
    apb_write_check(OffsetBudget, 32'd64);
    check(mode_write_count == count_before, "mode write from an error register");
    tx_state = '0;
    check_all_registers();
    check_irq("after the transaction");
    end_test();
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    tx_state = '0;
    tx_begin = '0;
    tx_commit = '0;
    tx_abort = '0;
    tx_cause = '{default: CauseNone};
    tx_abandon = '0;
    retry_run = '0;
    held_cycle = '0;
    held_begin = '0;
    query = '0;
    release_req = '0;
    take = '0;
    ecc_report = '0;
    data_inject_done = 1'b0;
    tag_inject_done = 1'b0;
    fatal = 1'b0;
    retire_full = 1'b0;
    model_retired = 0;
    begin_test("reset");
    do_reset();
    end_test();

    test_reset_values();
    test_map_sweep();
    test_control();
    test_budget();
    test_way_mask();
    test_predictor();
    test_hold_cap();
    test_write_while_active();
    test_setup_only();
    test_status();
    test_counters();
    test_held_counters();
    test_abort_run_saturation();
    test_timestamps();
    test_tracker_budget();
    test_tracker_full();
    test_tracker_ports();
    test_tracker_random();
    test_error_counters();
    test_error_status();
    test_error_timing();
    test_error_log();
    test_error_race();
`ifndef EWH_GATE
    test_error_saturation();
`endif
    test_error_random();
    test_inject();
    test_error_while_active();
    test_fatal_retire_full();
    test_retired_ways();
    test_reset_forgets();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $stop;
    end
    $finish;
  end

endmodule
