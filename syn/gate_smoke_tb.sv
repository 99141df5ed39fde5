`timescale 1ns / 10ps

module gate_smoke_tb;
  // packed widths of the port structs (Interface, section Ports)
  localparam int unsigned LoadReqWidth = 50;
  localparam int unsigned LoadRspWidth = 73;
  localparam int unsigned StoreReqWidth = 186;
  localparam int unsigned TxCmdWidth = 12;
  localparam int unsigned TxRspWidth = 79;
  localparam int unsigned AgeWidth = 55;
  localparam int unsigned FabReqWidth = 112;
  localparam int unsigned FabSnpWidth = 99;
  localparam int unsigned FabRspOutWidth = 17;
  localparam int unsigned FabRspInWidth = 7;
  localparam int unsigned FabDatOutWidth = 308;
  localparam int unsigned FabDatInWidth = 268;

  localparam int unsigned Records = 64;
  localparam int unsigned MemoryLines = 8;
  localparam int unsigned CycleLimit = 3000;
  localparam logic [5:0] CoreId = 6'd5;

  // encodings
  localparam logic [1:0] SizeHalf = 2'd1;
  localparam logic [1:0] SizeWord = 2'd2;
  localparam logic [1:0] SizeDouble = 2'd3;
  localparam logic [1:0] TxBegin = 2'd0;
  localparam logic [1:0] TxCommit = 2'd1;
  localparam logic [1:0] TxAbort = 2'd2;
  localparam logic [1:0] TxAck = 2'd3;
  localparam logic [2:0] RspBegin = 3'd0;
  localparam logic [2:0] RspCommit = 3'd1;
  localparam logic [2:0] RspAbort = 3'd2;
  localparam logic [2:0] RspAck = 3'd3;
  localparam logic [1:0] TxOk = 2'd0;
  localparam logic [1:0] TxAborted = 2'd1;
  localparam logic [2:0] CauseNone = 3'd0;
  localparam logic [2:0] CauseExplicit = 3'd3;
  localparam logic [2:0] ReqReadShared = 3'd0;
  localparam logic [2:0] ReqReadUnique = 3'd1;
  localparam logic [2:0] ReqWriteBack = 3'd2;
  localparam logic SnpUnique = 1'b1;
  localparam logic [2:0] RspSnpAckData = 3'd1;
  localparam logic [2:0] RspCompAck = 3'd4;
  localparam logic [1:0] RspWbAck = 2'd0;
  localparam logic [1:0] MesiS = 2'd1;
  localparam logic [1:0] MesiE = 2'd2;

  // registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegControl = 12'h008;
  localparam logic [11:0] RegWayMask = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegCommits0 = 12'h040;
  localparam logic [11:0] RegAbortsConflict0 = 12'h044;
  localparam logic [11:0] RegAbortsExplicit0 = 12'h04C;
  localparam logic [11:0] RegCommits1 = 12'h060;

  // lines of the program, A and B in one set of either build
  localparam logic [39:0] LineA = 40'h00_0000_1000;
  localparam logic [39:0] LineB = 40'h00_0000_3000;
  localparam logic [39:0] LineC = 40'h00_0000_2040;
  localparam logic [39:0] LineD = 40'h00_0000_4080;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [47:0] cycle = '0;
  logic running = 1'b0;
  int errors = 0;
  int checks = 0;
  string step = "reset";

  logic [1:0] load_req_valid_i = '0;
  wire [1:0] load_req_ready_o;
  logic [2*LoadReqWidth-1:0] load_req_i = '0;
  wire [1:0] load_rsp_valid_o;
  wire [2*LoadRspWidth-1:0] load_rsp_o;
  logic store_req_valid_i = 1'b0;
  wire [1:0] store_req_ready_o;
  logic [StoreReqWidth-1:0] store_req_i = '0;
  wire [1:0] store_buffer_empty_o;
  logic tx_cmd_valid_i = 1'b0;
  wire [1:0] tx_cmd_ready_o;
  logic [TxCmdWidth-1:0] tx_cmd_i = '0;
  wire [1:0] tx_rsp_valid_o;
  wire [2*TxRspWidth-1:0] tx_rsp_o;
  logic [1:0] interrupt_i = '0;
  logic apb_psel_i = 1'b0;
  logic apb_penable_i = 1'b0;
  logic apb_pwrite_i = 1'b0;
  logic [11:0] apb_paddr_i = '0;
  logic [31:0] apb_pwdata_i = '0;
  wire [31:0] apb_prdata_o;
  wire apb_pready_o;
  wire apb_pslverr_o;
  wire fab_req_valid_o;
  wire [FabReqWidth-1:0] fab_req_o;
  logic fab_snp_valid_i = 1'b0;
  wire fab_snp_ready_o;
  logic [FabSnpWidth-1:0] fab_snp_i = '0;
  wire fab_rsp_out_valid_o;
  wire [FabRspOutWidth-1:0] fab_rsp_out_o;
  logic fab_rsp_in_valid_i = 1'b0;
  wire fab_rsp_in_ready_o;
  logic [FabRspInWidth-1:0] fab_rsp_in_i = '0;
  wire fab_dat_out_valid_o;
  wire [FabDatOutWidth-1:0] fab_dat_out_o;
  logic fab_dat_in_valid_i = 1'b0;
  wire fab_dat_in_ready_o;
  logic [FabDatInWidth-1:0] fab_dat_in_i = '0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1'b1;

  ewh_l1d u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_id_i           (CoreId),
      .time_i              (cycle),
      .load_req_valid_i    (load_req_valid_i),
      .load_req_ready_o    (load_req_ready_o),
      .load_req_i          (load_req_i),
      .load_rsp_valid_o    (load_rsp_valid_o),
      .load_rsp_o          (load_rsp_o),
      .store_req_valid_i   (store_req_valid_i),
      .store_req_ready_o   (store_req_ready_o),
      .store_req_i         (store_req_i),
      .store_buffer_empty_o(store_buffer_empty_o),
      .tx_cmd_valid_i      (tx_cmd_valid_i),
      .tx_cmd_ready_o      (tx_cmd_ready_o),
      .tx_cmd_i            (tx_cmd_i),
      .tx_rsp_valid_o      (tx_rsp_valid_o),
      .tx_rsp_o            (tx_rsp_o),
      .interrupt_i         (interrupt_i),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .fab_req_valid_o     (fab_req_valid_o),
      .fab_req_ready_i     (1'b1),
      .fab_req_o           (fab_req_o),
      .fab_snp_valid_i     (fab_snp_valid_i),
      .fab_snp_ready_o     (fab_snp_ready_o),
      .fab_snp_i           (fab_snp_i),
      .fab_rsp_out_valid_o (fab_rsp_out_valid_o),
      .fab_rsp_out_ready_i (1'b1),
      .fab_rsp_out_o       (fab_rsp_out_o),
      .fab_rsp_in_valid_i  (fab_rsp_in_valid_i),
      .fab_rsp_in_ready_o  (fab_rsp_in_ready_o),
      .fab_rsp_in_i        (fab_rsp_in_i),
      .fab_dat_out_valid_o (fab_dat_out_valid_o),
      .fab_dat_out_ready_i (1'b1),
      .fab_dat_out_o       (fab_dat_out_o),
      .fab_dat_in_valid_i  (fab_dat_in_valid_i),
      .fab_dat_in_ready_o  (fab_dat_in_ready_o),
      .fab_dat_in_i        (fab_dat_in_i)
  );

  // records of the outputs
  logic [0:0] load_rsp_port[Records];
  logic [LoadRspWidth-1:0] load_rsp_seen[Records];
  logic [47:0] load_rsp_cycle[Records];
  logic load_rsp_taken[Records];
  int load_rsp_count = 0;

  logic [0:0] tx_rsp_thread[Records];
  logic [TxRspWidth-1:0] tx_rsp_seen[Records];
  logic [47:0] tx_rsp_cycle[Records];
  int tx_rsp_count = 0;
  int tx_rsp_next = 0;

  logic [FabReqWidth-1:0] request_seen[Records];
  int request_count = 0;
  int request_next = 0;

  logic [FabRspOutWidth-1:0] response_seen[Records];
  int response_count = 0;
  int response_next = 0;

  logic [FabDatOutWidth-1:0] beat_seen[Records];
  int beat_count = 0;
  int beat_next = 0;

  // Icarus 13 finds $isunknown of a concatenation true when it is not, so the outputs are
  // gathered in one wire first.
  wire [19:0] control_outputs = {
    load_req_ready_o,
    load_rsp_valid_o,
    store_req_ready_o,
    store_buffer_empty_o,
    tx_cmd_ready_o,
    tx_rsp_valid_o,
    apb_pready_o,
    apb_pslverr_o,
    fab_req_valid_o,
    fab_snp_ready_o,
    fab_rsp_out_valid_o,
    fab_rsp_in_ready_o,
    fab_dat_out_valid_o,
    fab_dat_in_ready_o
  };

  // Outputs are sampled at the falling edge, half a cycle after the inputs change, so a
  // transfer seen here is taken at the next rising edge.
  always @(negedge clk_i) begin
    if (running) begin
      if ($isunknown(control_outputs)) begin
        errors++;
        $display("cycle %0d: a valid or ready output is unknown (%b)", cycle, control_outputs);
      end

      for (int port = 0; port < 2; port++) begin
        if (load_rsp_valid_o[port] === 1'b1 && load_rsp_count < Records) begin
          load_rsp_port[load_rsp_count]  = port[0];
          load_rsp_seen[load_rsp_count]  = load_rsp_o[port*LoadRspWidth+:LoadRspWidth];
          load_rsp_cycle[load_rsp_count] = cycle;
          load_rsp_taken[load_rsp_count] = 1'b0;
          load_rsp_count++;
        end
      end

      for (int thread = 0; thread < 2; thread++) begin
        if (tx_rsp_valid_o[thread] === 1'b1 && tx_rsp_count < Records) begin
          tx_rsp_thread[tx_rsp_count] = thread[0];
          tx_rsp_seen[tx_rsp_count]   = tx_rsp_o[thread*TxRspWidth+:TxRspWidth];
          tx_rsp_cycle[tx_rsp_count]  = cycle;
          tx_rsp_count++;
        end
      end

      if (fab_req_valid_o === 1'b1 && request_count < Records) begin
        request_seen[request_count] = fab_req_o;
        request_count++;
      end

      if (fab_rsp_out_valid_o === 1'b1 && response_count < Records) begin
        response_seen[response_count] = fab_rsp_out_o;
        response_count++;
      end

      if (fab_dat_out_valid_o === 1'b1 && beat_count < Records) begin
        beat_seen[beat_count] = fab_dat_out_o;
        beat_count++;
      end
    end
  end

  // watchdog
  always @(posedge clk_i) begin
    if (cycle == CycleLimit) begin
      errors++;
      $display("watchdog: no progress in step '%s' after %0d cycles", step, cycle);
      finish_test();
    end
  end

  // checks
  task automatic check(input string label, input logic [511:0] expected, input logic [511:0] seen);
    checks++;
    if (seen === expected) begin
      $display("check %s: expected %0h, saw %0h", label, expected, seen);
    end else begin
      errors++;
      $display("check %s: expected %0h, saw %0h, MISMATCH", label, expected, seen);
    end
  endtask

  task automatic finish_test();
    if (request_next != request_count || response_next != response_count ||
        beat_next != beat_count || tx_rsp_next != tx_rsp_count) begin
      errors++;
      $display("unexpected messages: %0d requests, %0d responses, %0d data beats, %0d tx responses",
               request_count - request_next, response_count - response_next,
               beat_count - beat_next, tx_rsp_count - tx_rsp_next);
    end
    for (int index = 0; index < load_rsp_count; index++) begin
      if (!load_rsp_taken[index]) begin
        errors++;
        $display("unexpected load response %0h in cycle %0d", load_rsp_seen[index],
                 load_rsp_cycle[index]);
      end
    end
    if (errors == 0) begin
      $display("gate smoke: PASS, %0d checks in %0d cycles", checks, cycle);
      $finish;
    end else begin
      $display("gate smoke: FAIL, %0d errors in %0d checks, %0d cycles", errors, checks, cycle);
      $fatal(1, "gate smoke failed");
    end
  endtask

  // home node memory, each byte initially its address bits [7:0] xor [15:8]
  logic [33:0] memory_line[MemoryLines];
  logic [511:0] memory_data[MemoryLines];
  int memory_used = 0;

  function automatic logic [511:0] pattern(input logic [39:0] line);
    logic [511:0] data;
    logic [ 39:0] address;
    for (int index = 0; index < 64; index++) begin
      address = {line[39:6], 6'd0} + index;
      data[8*index+:8] = address[7:0] ^ address[15:8];
    end
    return data;
  endfunction

  function automatic logic [511:0] memory_read(input logic [39:0] line);
    for (int index = 0; index < memory_used; index++) begin
      if (memory_line[index] == line[39:6]) return memory_data[index];
    end
    return pattern(line);
  endfunction

  task automatic memory_write(input logic [39:0] line, input logic [511:0] data);
    for (int index = 0; index < memory_used; index++) begin
      if (memory_line[index] == line[39:6]) begin
        memory_data[index] = data;
        return;
      end
    end
    memory_line[memory_used] = line[39:6];
    memory_data[memory_used] = data;
    memory_used++;
  endtask

  task automatic begin_step(input string name);
    step = name;
    $display("step %s from cycle %0d", name, cycle);
  endtask

  // core side, every driver starting just after a rising edge
  task automatic next_cycle();
    @(posedge clk_i);
    #1;
  endtask

  // Records are read a step after the falling edge, once the monitors of that edge have run,
  // so that the cycle count does not depend on the simulator's order of processes.
  task automatic wait_records();
    @(negedge clk_i);
    #1;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic load(input int port, input logic [5:0] id, input logic [39:0] address,
                      input logic [1:0] size, output logic [47:0] accepted);
    next_cycle();
    load_req_i[port*LoadReqWidth+:LoadReqWidth] = {1'b0, id, address, size, 1'b0};
    load_req_valid_i[port] = 1'b1;
    forever begin
      @(negedge clk_i);
      if (load_req_ready_o[port] === 1'b1) break;
    end
    accepted = cycle;
    next_cycle();
    load_req_valid_i[port] = 1'b0;
  endtask

  // the response of thread 0's load id, on either port
  task automatic load_response(input logic [5:0] id, input logic [63:0] expected,
                               input logic [47:0] accepted, input int hit_port);
    int found;
    found = -1;
    while (found < 0) begin
      for (int index = 0; index < load_rsp_count; index++) begin
        if (found < 0 && !load_rsp_taken[index] && load_rsp_seen[index][71:66] == id) found = index;
      end
      if (found < 0) wait_records();
    end
    load_rsp_taken[found] = 1'b1;
    check($sformatf("%s load %0d thread", step, id), 1'b0, load_rsp_seen[found][72]);
    check($sformatf("%s load %0d status", step, id), 2'd0, load_rsp_seen[found][1:0]);
    check($sformatf("%s load %0d data", step, id), expected, load_rsp_seen[found][65:2]);
    if (hit_port >= 0) begin
      check($sformatf("%s load %0d hit latency", step, id), 4, load_rsp_cycle[found] - accepted);
      check($sformatf("%s load %0d hit port", step, id), hit_port, load_rsp_port[found]);
    end
  endtask

  task automatic hit(input int port, input logic [5:0] id, input logic [39:0] address,
                     input logic [1:0] size, input logic [63:0] expected);
    logic [47:0] accepted;
    load(port, id, address, size, accepted);
    load_response(id, expected, accepted, port);
  endtask

  task automatic store(input logic [39:0] chunk, input logic [127:0] data, input logic [15:0] mask);
    next_cycle();
    store_req_i = {1'b0, chunk, data, mask, 1'b0};
    store_req_valid_i = 1'b1;
    forever begin
      @(negedge clk_i);
      if (store_req_ready_o[0] === 1'b1) break;
    end
    next_cycle();
    store_req_valid_i = 1'b0;
  endtask

  task automatic wait_store_buffer_empty();
    forever begin
      @(negedge clk_i);
      if (store_buffer_empty_o[0] === 1'b1) break;
    end
    next_cycle();
  endtask

  task automatic command(input logic [1:0] op, input logic [7:0] code, input logic [2:0] rsp_op,
                         input logic [1:0] result, input logic [2:0] cause, input logic [2:0] depth,
                         input int latency, output logic [47:0] accepted);
    logic [TxRspWidth-1:0] seen;
    next_cycle();
    tx_cmd_i = {1'b0, op, code, 1'b0};
    tx_cmd_valid_i = 1'b1;
    forever begin
      @(negedge clk_i);
      if (tx_cmd_ready_o[0] === 1'b1) break;
    end
    accepted = cycle;
    next_cycle();
    tx_cmd_valid_i = 1'b0;

    while (tx_rsp_next == tx_rsp_count) wait_records();
    seen = tx_rsp_seen[tx_rsp_next];
    check($sformatf("%s tx response thread", step), 1'b0, tx_rsp_thread[tx_rsp_next]);
    check($sformatf("%s tx response latency", step), latency, tx_rsp_cycle[tx_rsp_next] - accepted);
    tx_rsp_next++;
    check($sformatf("%s tx response op", step), rsp_op, seen[77:75]);
    check($sformatf("%s tx response result", step), result, seen[74:73]);
    check($sformatf("%s tx response cause", step), cause, seen[72:70]);
    check($sformatf("%s tx response code", step), (cause == CauseExplicit) ? code : 8'd0,
          seen[69:62]);
    check($sformatf("%s tx response line", step), 34'd0, seen[61:28]);
    check($sformatf("%s tx response depth", step), depth, seen[27:25]);
  endtask

  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [31:0] expected);
    next_cycle();
    apb_psel_i   = 1'b1;
    apb_pwrite_i = write;
    apb_paddr_i  = address;
    apb_pwdata_i = data;
    next_cycle();
    apb_penable_i = 1'b1;
    @(negedge clk_i);
    check($sformatf("apb %0h pready", address), 1'b1, apb_pready_o);
    check($sformatf("apb %0h pslverr", address), 1'b0, apb_pslverr_o);
    if (!write) check($sformatf("apb read %0h", address), expected, apb_prdata_o);
    next_cycle();
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i = 1'b0;
  endtask

  // home node side
  task automatic expect_request(input logic [2:0] op, input logic [39:0] line, input logic tx,
                                output logic [4:0] txn);
    logic [FabReqWidth-1:0] seen;
    while (request_next == request_count) wait_records();
    seen = request_seen[request_next];
    request_next++;
    txn = seen[102:98];
    check($sformatf("%s request op", step), op, seen[111:109]);
    check($sformatf("%s request source", step), CoreId, seen[108:103]);
    check($sformatf("%s request address", step), line, seen[97:58]);
    check($sformatf("%s request tx", step), tx, seen[0]);
    if (op == ReqReadShared || op == ReqReadUnique) begin
      check($sformatf("%s request age core", step), CoreId, seen[7:2]);
      check($sformatf("%s request age thread", step), 1'b0, seen[1]);
    end
  endtask

  // a transactional request carries the timestamp of its outer BEGIN
  task automatic expect_timestamp(input logic [47:0] expected);
    check($sformatf("%s request age timestamp", step), expected,
          request_seen[request_next-1][55:8]);
  endtask

  task automatic expect_response(input logic [2:0] op, input logic [7:0] id);
    logic [FabRspOutWidth-1:0] seen;
    while (response_next == response_count) wait_records();
    seen = response_seen[response_next];
    response_next++;
    check($sformatf("%s response op", step), op, seen[16:14]);
    check($sformatf("%s response source", step), CoreId, seen[13:8]);
    check($sformatf("%s response id", step), id, seen[7:0]);
  endtask

  // two beats of a line, beat 0 first, returned as the home node takes them
  task automatic expect_line(input logic snoop, input logic [7:0] id, input logic [511:0] expected,
                             output logic [511:0] line);
    logic [FabDatOutWidth-1:0] seen;
    for (int beat = 0; beat < 2; beat++) begin
      while (beat_next == beat_count) wait_records();
      seen = beat_seen[beat_next];
      beat_next++;
      check($sformatf("%s beat %0d snoop", step, beat), snoop, seen[307]);
      check($sformatf("%s beat %0d source", step, beat), CoreId, seen[306:301]);
      check($sformatf("%s beat %0d id", step, beat), id, seen[300:293]);
      check($sformatf("%s beat %0d number", step, beat), beat, seen[292]);
      check($sformatf("%s beat %0d data", step, beat), expected[256*beat+:256], seen[291:36]);
      check($sformatf("%s beat %0d mask", step, beat), 32'hFFFF_FFFF, seen[35:4]);
      check($sformatf("%s beat %0d poison", step, beat), 4'h0, seen[3:0]);
      line[256*beat+:256] = seen[291:36];
    end
  endtask

  task automatic fill(input logic [4:0] txn, input logic [1:0] grant, input logic [39:0] line);
    logic [511:0] data;
    next_cycle();
    data = memory_read(line);
    for (int beat = 0; beat < 2; beat++) begin
      fab_dat_in_i = {txn, beat[0], grant, data[256*beat+:256], 4'h0};
      fab_dat_in_valid_i = 1'b1;
      forever begin
        @(negedge clk_i);
        if (fab_dat_in_ready_o === 1'b1) break;
      end
      next_cycle();
    end
    fab_dat_in_valid_i = 1'b0;
  endtask

  task automatic response_in(input logic [1:0] op, input logic [4:0] txn);
    next_cycle();
    fab_rsp_in_i = {op, txn};
    fab_rsp_in_valid_i = 1'b1;
    forever begin
      @(negedge clk_i);
      if (fab_rsp_in_ready_o === 1'b1) break;
    end
    next_cycle();
    fab_rsp_in_valid_i = 1'b0;
  endtask

  // a plain requester of core 9 with timestamp 0
  task automatic snoop(input logic op, input logic [7:0] id, input logic [39:0] line);
    next_cycle();
    fab_snp_i = {op, id, line[39:6], 48'd0, 6'd9, 1'b0, 1'b0};
    fab_snp_valid_i = 1'b1;
    forever begin
      @(negedge clk_i);
      if (fab_snp_ready_o === 1'b1) break;
    end
    next_cycle();
    fab_snp_valid_i = 1'b0;
  endtask

  // a load of thread 0 that misses, filled by the home node
  task automatic miss(input int port, input logic [5:0] id, input logic [39:0] address,
                      input logic [1:0] size, input logic [1:0] grant, input logic [63:0] expected);
    logic [47:0] accepted;
    logic [ 4:0] txn;
    load(port, id, address, size, accepted);
    expect_request(ReqReadShared, {address[39:6], 6'd0}, 1'b0, txn);
    fill(txn, grant, address);
    expect_response(RspCompAck, {3'd0, txn});
    load_response(id, expected, accepted, -1);
  endtask

  // the program
  logic [ 47:0] accepted;
  logic [  4:0] txn;
  logic [ 47:0] timestamp;
  logic [511:0] line;
  logic [511:0] expected_line;

  initial begin
    repeat (8) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    idle(4);
    running = 1'b1;

    begin_step("registers");
    apb_access(1'b0, RegId, '0, 32'h4557_4801);
    apb_access(1'b0, RegVersion, '0, 32'h0000_0102);
    // way masks put every fill of thread 0 into way 0, so the eviction below is known
    apb_access(1'b1, RegControl, 32'h0000_0002, '0);
    apb_access(1'b1, RegWayMask, 32'h0000_FE01, '0);
    apb_access(1'b0, RegControl, '0, 32'h0000_0002);
    apb_access(1'b0, RegWayMask, '0, 32'h0000_FE01);

    begin_step("miss");
    miss(0, 6'd1, LineA + 40'h08, SizeDouble, MesiE, 64'h1F1E_1D1C_1B1A_1918);

    begin_step("hit");
    hit(1, 6'd2, LineA + 40'h10, SizeWord, 64'h0000_0000_0302_0100);
    hit(0, 6'd3, LineA + 40'h38, SizeDouble, 64'h2F2E_2D2C_2B2A_2928);

    begin_step("partial store");
    store(LineA, 128'hEEEE_EEEE_EEEE_EEEE_A7A6_A5A4_EEEE_EEEE, 16'h00F0);
    wait_store_buffer_empty();
    hit(1, 6'd4, LineA, SizeDouble, 64'hA7A6_A5A4_1312_1110);

    begin_step("eviction");
    miss(0, 6'd5, LineB, SizeWord, MesiS, 64'h0000_0000_3332_3130);
    expect_request(ReqWriteBack, LineA, 1'b0, txn);
    check("eviction write-back txn in 16 to 23", 1'b1, txn >= 5'd16 && txn <= 5'd23);
    expected_line = pattern(LineA);
    expected_line[32+:32] = 32'hA7A6_A5A4;
    expect_line(1'b0, {3'd0, txn}, expected_line, line);
    memory_write(LineA, line);
    response_in(RspWbAck, txn);

    begin_step("refill");
    miss(0, 6'd6, LineA, SizeDouble, MesiE, 64'hA7A6_A5A4_1312_1110);

    begin_step("snoop");
    store(LineA + 40'h20, 128'hEEEE_EEEE_EEEE_EEEE_EEEE_EEEE_EEEE_7766, 16'h0003);
    wait_store_buffer_empty();
    snoop(SnpUnique, 8'h33, LineA);
    expect_response(RspSnpAckData, 8'h33);
    expected_line[256+:16] = 16'h7766;
    expect_line(1'b1, 8'h33, expected_line, line);
    memory_write(LineA, line);
    miss(1, 6'd7, LineA + 40'h20, SizeHalf, MesiE, 64'h0000_0000_0000_7766);

    begin_step("commit");
    command(TxBegin, 8'd0, RspBegin, TxOk, CauseNone, 3'd1, 2, accepted);
    timestamp = accepted + 1'b1;
    store(LineC, 128'hDFDE_DDDC_DBDA_D9D8_D7D6_D5D4_D3D2_D1D0, 16'hFFFF);
    expect_request(ReqReadUnique, LineC, 1'b1, txn);
    expect_timestamp(timestamp);
    fill(txn, MesiE, LineC);
    expect_response(RspCompAck, {3'd0, txn});
    idle(8);
    hit(0, 6'd8, LineC + 40'h04, SizeWord, 64'h0000_0000_D7D6_D5D4);
    command(TxCommit, 8'd0, RspCommit, TxOk, CauseNone, 3'd0, 2, accepted);
    wait_store_buffer_empty();
    hit(1, 6'd9, LineC + 40'h08, SizeDouble, 64'hDFDE_DDDC_DBDA_D9D8);

    begin_step("abort");
    command(TxBegin, 8'd0, RspBegin, TxOk, CauseNone, 3'd1, 2, accepted);
    timestamp = accepted + 1'b1;
    store(LineD, 128'hEEEE_EEEE_EEEE_EEEE_EEEE_EEEE_E3E2_E1E0, 16'h000F);
    expect_request(ReqReadUnique, LineD, 1'b1, txn);
    expect_timestamp(timestamp);
    fill(txn, MesiE, LineD);
    expect_response(RspCompAck, {3'd0, txn});
    // Long enough for the store's ownership lookup, so that the abort invalidates the line
    // and the load below misses.
    idle(16);
    command(TxAbort, 8'h5A, RspAbort, TxAborted, CauseExplicit, 3'd0, 3, accepted);
    check("abort consecutive aborts", 16'd1, tx_rsp_seen[tx_rsp_next-1][24:9]);
    command(TxAck, 8'd0, RspAck, TxOk, CauseNone, 3'd0, 2, accepted);
    @(negedge clk_i);
    check("abort store buffer empty", 1'b1, store_buffer_empty_o[0]);
    next_cycle();
    miss(0, 6'd10, LineD, SizeWord, MesiE, 64'h0000_0000_C3C2_C1C0);

    begin_step("counters");
    apb_access(1'b0, RegCommits0, '0, 32'd1);
    apb_access(1'b0, RegAbortsExplicit0, '0, 32'd1);
    apb_access(1'b0, RegAbortsConflict0, '0, 32'd0);
    apb_access(1'b0, RegCommits1, '0, 32'd0);
    apb_access(1'b0, RegStatus, '0, 32'd0);

    begin_step("quiet");
    idle(16);
    finish_test();
  end
endmodule
