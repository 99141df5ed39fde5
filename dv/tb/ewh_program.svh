class ewh_op;
  op_kind_e             kind;
  paddr_t               addr;
  access_size_e         size;
  logic         [127:0] data;
  logic         [ 15:0] mask;
  logic         [  7:0] code;
  int unsigned          cycles;
  int                   block_start = -1;
  int                   block_end   = -1;
  bit                   retry;
  bit                   abandon;
  bit                   expect_data;
  logic         [ 63:0] expected;
  int                   latency     = -1;
  int                   replays;
  int                   port          = -1;
  int                   answered_port = -1;
  longint               accepted_at   = -1;
  longint               first_accepted_at = -1;
  bit                   expect_error;
  bit                   answered;
  load_status_e         status;

  // read-modify-write: a store of the value its source load returned, plus one
  ewh_op                source;
  logic         [ 63:0] loaded;
  bit                   loaded_valid;

  function logic [127:0] increment_data();
    logic [127:0] lanes = '0;
    lanes[64*source.addr[3]+:64] = source.loaded + 64'd1;
    return lanes;
  endfunction

  function string describe();
    case (kind)
      OpLoad, OpDeviceLoad: return $sformatf("%s %h size %0d", kind.name(), addr, size_bytes(size));
      OpStore, OpDeviceStore: return $sformatf("%s %h mask %h", kind.name(), addr, mask);
      OpAbort: return $sformatf("OpAbort code %h", code);
      OpDelay, OpInterrupt: return $sformatf("%s %0d", kind.name(), cycles);
      default: return kind.name();
    endcase
  endfunction
endclass

// knobs of generated traffic, copied into each program before it is randomized
class ewh_traffic;
  int unsigned blocks_min = 4;
  int unsigned blocks_max = 10;
  int unsigned block_ops_min = 2;
  int unsigned block_ops_max = 10;
  int unsigned tx_percent = 0;
  int unsigned store_percent = 40;
  int unsigned fence_percent = 3;
  int unsigned delay_percent = 5;
  int unsigned device_percent = 0;
  int unsigned hot_percent = 30;
  int unsigned shared_percent = 30;
  int unsigned byte_mask_percent = 30;
  int unsigned nest_percent = 20;
  int unsigned explicit_abort_percent = 5;
  int unsigned interrupt_percent = 5;
  int unsigned overflow_percent = 0;
  int unsigned overflow_writes_percent = 50;
  int unsigned nesting_overflow_percent = 0;
  int unsigned tx_device_percent = 0;
endclass

class ewh_program;
  rand int unsigned blocks;
  rand int unsigned tx_percent;
  rand int unsigned store_percent;
  rand int unsigned ops_max;

  int unsigned      blocks_min;
  int unsigned      blocks_max;
  int unsigned      tx_percent_max;
  int unsigned      store_percent_base;
  int unsigned      ops_min;
  int unsigned      ops_limit;

  ewh_traffic       traffic;
  ewh_tb_cfg        cfg;
  int               agent;
  ewh_op            ops                [$];

  constraint shape_c {
    blocks >= blocks_min;
    blocks <= blocks_max;
    tx_percent <= tx_percent_max;
    tx_percent >= tx_percent_max / 2;
    store_percent >= store_percent_base / 2;
    store_percent <= store_percent_base + store_percent_base / 2;
    ops_max >= ops_min;
    ops_max <= ops_limit;
  }

  function new(ewh_tb_cfg cfg, ewh_traffic traffic, int agent);
    this.cfg = cfg;
    this.traffic = traffic;
    this.agent = agent;
    if (traffic == null) return;
    blocks_min = traffic.blocks_min;
    blocks_max = traffic.blocks_max;
    tx_percent_max = traffic.tx_percent;
    store_percent_base = traffic.store_percent;
    ops_min = traffic.block_ops_min;
    ops_limit = traffic.block_ops_max;
  endfunction

  function void post_randomize();
    ops.delete();
    for (int i = 0; i < blocks; i++) begin
      if ($urandom_range(99) < tx_percent) add_transaction();
      else add_plain(int'($urandom_range(ops_max, ops_min)));
    end
  endfunction

  function line_addr_t pick_line();
    int unsigned roll = $urandom_range(99);
    if (roll < traffic.hot_percent && cfg.hot_lines.size() > 0)
      return cfg.hot_lines[$urandom_range(cfg.hot_lines.size()-1)];
    if (roll < traffic.hot_percent + traffic.shared_percent && cfg.shared_lines.size() > 0)
      return cfg.shared_lines[$urandom_range(cfg.shared_lines.size()-1)];
    return cfg.private_lines[agent][$urandom_range(cfg.private_lines[agent].size()-1)];
  endfunction

  function ewh_op make_load(line_addr_t line, bit device = 0);
    ewh_op op = new();
    int size = int'($urandom_range(3));
    op.kind = device ? OpDeviceLoad : OpLoad;
    op.size = access_size_e'(size);
    op.addr = line_base(line) + paddr_t'($urandom_range(63) & ~((1 << size) - 1));
    return op;
  endfunction

  function ewh_op make_store(line_addr_t line, bit device = 0);
    ewh_op op = new();
    op.kind = device ? OpDeviceStore : OpStore;
    op.addr = line_base(line) + paddr_t'(16 * $urandom_range(3));
    op.data = {$urandom(), $urandom(), $urandom(), $urandom()};
    case ($urandom_range(
        99
    ) < traffic.byte_mask_percent ? 0 : $urandom_range(
        1, 3
    ))
      0: op.mask = 16'($urandom());
      1: op.mask = 16'hFFFF;
      2: op.mask = 16'hFF << (8 * $urandom_range(1));
      default: op.mask = 16'hF << (4 * $urandom_range(3));
    endcase
    if (op.mask == '0) op.mask = 16'h0001;
    return op;
  endfunction

  function ewh_op make(op_kind_e kind, int unsigned cycles = 0);
    ewh_op op = new();
    op.kind   = kind;
    op.cycles = cycles;
    return op;
  endfunction

  function void add_access();
    int unsigned roll = $urandom_range(99);
    if (roll < store_percent) ops.push_back(make_store(pick_line()));
    else ops.push_back(make_load(pick_line()));
  endfunction

  function void add_plain(int count);
    for (int i = 0; i < count; i++) begin
      int unsigned roll = $urandom_range(99);
      if (roll < traffic.fence_percent) ops.push_back(make(OpFence));
      else if (roll < traffic.fence_percent + traffic.delay_percent)
        ops.push_back(make(OpDelay, $urandom_range(20, 1)));
      else if (roll < traffic.fence_percent + traffic.delay_percent + traffic.device_percent &&
               cfg.device_lines.size() > 0)
        add_device();
      else add_access();
    end
  endfunction

  // device loads that must follow earlier stores wait for the fence
  function void add_device();
    line_addr_t line = cfg.device_lines[$urandom_range(cfg.device_lines.size()-1)];
    if ($urandom_range(1)) begin
      ops.push_back(make(OpFence));
      ops.push_back(make_load(line, 1));
    end else ops.push_back(make_store(line, 1));
  endfunction

  function void add_body(int count);
    for (int i = 0; i < count; i++) add_access();
  endfunction

  function void add_transaction();
    int start = ops.size();
    int unsigned roll = $urandom_range(99);
    bit retry = 1;
    int body = int'($urandom_range(ops_max, ops_min));

    ops.push_back(make(OpBegin));
    if (roll < traffic.overflow_percent) begin
      add_overflow();
      retry = 0;
    end else if (roll < traffic.overflow_percent + traffic.nesting_overflow_percent) begin
      for (int i = 0; i < 7; i++) ops.push_back(make(OpBegin));
      retry = 0;
    end else begin
      add_body(body / 2);
      if ($urandom_range(99) < traffic.nest_percent) begin
        int depth = int'($urandom_range(3, 1));
        for (int i = 0; i < depth; i++) ops.push_back(make(OpBegin));
        add_body(body - body / 2);
        for (int i = 0; i < depth; i++) ops.push_back(make(OpCommit));
      end else add_body(body - body / 2);
      if ($urandom_range(99) < traffic.interrupt_percent) begin
        ops.insert($urandom_range(ops.size() - 1, start + 1), make(
                   OpInterrupt, $urandom_range(12, 2)));
        retry = 0;
      end
      if ($urandom_range(99) < traffic.tx_device_percent && cfg.device_lines.size() > 0) begin
        line_addr_t line = cfg.device_lines[$urandom_range(cfg.device_lines.size()-1)];
        ops.push_back($urandom_range(1) ? make_load(line, 1) : make_store(line, 1));
        retry = 0;
      end
    end

    if ($urandom_range(99) < traffic.explicit_abort_percent) begin
      ewh_op abort = make(OpAbort);
      abort.code = 8'($urandom());
      ops.push_back(abort);
      retry = 0;
    end else ops.push_back(make(OpCommit));

    for (int i = start; i < ops.size(); i++) begin
      ops[i].block_start = start;
      ops[i].block_end = ops.size();
      ops[i].retry = retry;
    end
  endfunction

  // more distinct lines of one set than there are ways
  function void add_overflow();
    set_t set = set_t'($urandom());
    int   count = int'($urandom_range(12, 9));
    bit   writes = $urandom_range(99) < traffic.overflow_writes_percent;
    for (int i = 0; i < count; i++) begin
      line_addr_t line = {tag_t'(27'h40000 + agent * 64 + i), set};
      if (writes) ops.push_back(make_store(line));
      else ops.push_back(make_load(line));
    end
  endfunction
endclass

// hand-written programs for directed tests
class ewh_script extends ewh_program;
  int open_start = -1;

  function new(ewh_tb_cfg cfg, int agent);
    super.new(cfg, null, agent);
  endfunction

  function void load(paddr_t addr, access_size_e size = SizeDouble);
    ewh_op op = new();
    if ((addr & paddr_t'(size_bytes(size) - 1)) != 0)
      $fatal(1, "script load %h of size %0d is not aligned", addr, size_bytes(size));
    op.kind = cfg.is_device(addr) ? OpDeviceLoad : OpLoad;
    op.addr = addr;
    op.size = size;
    ops.push_back(op);
  endfunction

  // a load held to one port, for tests of a port's own checks
  function void load_on(int port, paddr_t addr, access_size_e size = SizeDouble);
    load(addr, size);
    ops[$].port = port;
  endfunction

  // a plain load of a word known to be poisoned or uncorrectable
  function void load_error(paddr_t addr, access_size_e size = SizeDouble, int port = -1);
    load(addr, size);
    ops[$].expect_error = 1;
    ops[$].port = port;
  endfunction

  // a load whose value the test knows from its own stimulus
  function void load_expect(paddr_t addr, access_size_e size, logic [63:0] value);
    load(addr, size);
    ops[$].expect_data = 1;
    ops[$].expected = value;
  endfunction

  function void store(paddr_t addr, logic [127:0] data, logic [15:0] mask = '1);
    ewh_op op = new();
    op.kind = cfg.is_device(addr) ? OpDeviceStore : OpStore;
    op.addr = chunk_of(addr);
    op.data = data;
    op.mask = mask;
    ops.push_back(op);
  endfunction

  // load a 64-bit counter and store it back incremented, both in program order
  function void increment(paddr_t addr);
    ewh_op op = new();
    load(addr, SizeDouble);
    op.kind = OpStore;
    op.addr = chunk_of(addr);
    op.mask = addr[3] ? 16'hFF00 : 16'h00FF;
    op.source = ops[$];
    ops.push_back(op);
  endfunction

  function void store_random(paddr_t addr, logic [15:0] mask = '1);
    store(addr, {$urandom(), $urandom(), $urandom(), $urandom()}, mask);
  endfunction

  function void tx_begin();
    if (open_start < 0) open_start = ops.size();
    ops.push_back(make(OpBegin));
  endfunction

  function void tx_commit(bit outer = 1, bit retry = 1);
    ops.push_back(make(OpCommit));
    if (outer) close(retry);
  endfunction

  function void tx_abort(logic [7:0] code);
    ewh_op op = make(OpAbort);
    op.code = code;
    ops.push_back(op);
    close(0);
  endfunction

  function void close(bit retry);
    for (int i = open_start; i < ops.size(); i++) begin
      ops[i].block_start = open_start;
      ops[i].block_end = ops.size();
      ops[i].retry = retry;
    end
    open_start = -1;
  endfunction

  function void ack(bit abandon);
    ewh_op op = make(OpAck);
    op.abandon = abandon;
    ops.push_back(op);
  endfunction

  function void fence();
    ops.push_back(make(OpFence));
  endfunction

  function void delay(int unsigned cycles);
    ops.push_back(make(OpDelay, cycles));
  endfunction

  function void interrupt(int unsigned cycles);
    ops.push_back(make(OpInterrupt, cycles));
  endfunction

  // a flag shared by every thread, raised by one and awaited by others
  function void signal(int unsigned flag);
    ops.push_back(make(OpSignal, flag));
  endfunction

  function void wait_for(int unsigned flag);
    ops.push_back(make(OpWait, flag));
  endfunction

  function void command(op_kind_e kind, logic [7:0] code = 0);
    ewh_op op = make(kind);
    op.code = code;
    ops.push_back(op);
  endfunction
endclass
