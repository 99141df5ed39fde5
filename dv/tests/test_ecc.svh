// Errors are planted on a line that core 0 owns, by the injection register on the drain write of
// a whole chunk, or by the backdoor; expected syndromes come from the reference columns.
virtual class ewh_ecc_test extends ewh_test;
  localparam logic [31:0] LogValid = 32'h8000_0000;
  // fields compared in every log: all but the line-known bit of a tag error
  localparam logic [31:0] DataOpen = 32'h0000_0000;
  localparam logic [31:0] TagOpen = 32'h0000_0010;
  localparam line_addr_t BaseLine = line_addr_t'(40'h00_0400_0000 >> 6);

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.errors_planned = 1;
  endfunction

  function logic [127:0] chunk_value(line_addr_t line, int chunk);
    return {32'hC0DE_0000 | 32'(chunk), 32'(line), 32'h5EED_0000 | 32'(chunk), ~32'(line)};
  endfunction

  function logic [63:0] word_value(line_addr_t line, int word);
    return chunk_value(line, word / 2) [64*(word%2)+:64];
  endfunction

  function paddr_t word_addr(line_addr_t line, int word);
    return line_base(line) + paddr_t'(8 * word);
  endfunction

  function logic [31:0] inject_value(bit tag, bit two, int first, int second);
    logic [31:0] value = '0;
    value[0] = 1'b1;
    value[1] = tag;
    value[2] = two;
    value[14:8] = 7'(first);
    value[22:16] = 7'(second);
    return value;
  endfunction

  function logic [31:0] log_value(bit tag, tag_copy_e copy, bit uncorrectable, bit line_known,
                                  set_t set, way_t way, int word, logic [7:0] syndrome);
    logic [31:0] value = LogValid;
    value[0] = tag;
    value[2:1] = copy;
    value[3] = uncorrectable;
    value[4] = line_known;
    value[11:5] = 7'(set);
    value[14:12] = way;
    value[17:15] = 3'(word);
    value[25:18] = syndrome;
    return value;
  endfunction

  task run_script(ewh_script steps, longint limit = 20000);
    submit(steps);
    run_programs(limit);
    env.wait_quiet(limit);
  endtask

  // the agent's core takes the line in M with known data
  task own_line(int agent, line_addr_t line);
    ewh_script steps = script(agent);
    for (int chunk = 0; chunk < ChunksPerLine; chunk++)
      steps.store(line_base(line) + paddr_t'(16 * chunk), chunk_value(line, chunk));
    steps.fence();
    run_script(steps);
  endtask

  task arm(int core, bit tag, bit two, int first, int second = 0, bit refused = 0);
    apb_write(core, ewh_apb_driver::ErrInjectOffset, inject_value(tag, two, first, second),
              refused);
  endtask

  task wait_applied(int core, string what);
    logic [31:0] value = 32'h1;
    for (int i = 0; i < 200 && value[0] && !env.stopped; i++)
      env.apb[core].read_value(ewh_apb_driver::ErrInjectOffset, value);
    if (value[0])
      env.error("test", $sformatf("core %0d: injection for %s never applied", core, what));
  endtask

  // Flips bits of word 0 of one chunk through the injection register, on the drain write of a
  // store of the whole chunk to a line the core already owns, so that no fill writes first.
  task plant(int agent, line_addr_t line, int chunk, bit two, int first, int second = 0);
    ewh_script steps = script(agent);
    paddr_t addr = line_base(line) + paddr_t'(16 * chunk);
    longint start = env.cycle;
    arm(agent / 2, 0, two, first, second);
    steps.store(addr, chunk_value(line, chunk));
    steps.fence();
    run_script(steps);
    wait_applied(agent / 2, $sformatf("chunk %h", addr));
    // the flip lands on the drain write, after the store's own value
    if (two) begin
      longint after = start;
      foreach (env.model.history[addr][i])
      if (env.model.history[addr][i].agent == agent && env.model.history[addr][i].lo >= after)
        after = env.model.history[addr][i].lo + 1;
      env.model.poison_word(addr, after, env.cycle);
    end
  endtask

  task expect_counters(int core, int tag_corrected, int tag_uncorrected, int data_corrected,
                       int data_uncorrected);
    ewh_apb_driver apb = env.apb[core];
    apb.read_expect(ewh_apb_driver::ErrTagCorrectedOffset, tag_corrected);
    apb.read_expect(ewh_apb_driver::ErrTagUncorrectedOffset, tag_uncorrected);
    apb.read_expect(ewh_apb_driver::ErrDataCorrectedOffset, data_corrected);
    apb.read_expect(ewh_apb_driver::ErrDataUncorrectedOffset, data_uncorrected);
  endtask

  // the way field is compared only where the backdoor can tell it
  task expect_log(int core, logic [31:0] expected, logic [31:0] open, line_addr_t line,
                  bit check_line = 1);
    logic [31:0] seen, mask = ~open;
    way_t way;
    ewh_apb_driver apb = env.apb[core];
    if (env.backdoor == null || !env.backdoor.find_way(core, line, way)) mask[14:12] = '0;
    else expected[14:12] = way;
    apb.read_value(ewh_apb_driver::ErrLogOffset, seen);
    if ((seen & mask) !== (expected & mask))
      env.error($sformatf("core %0d log", core), $sformatf(
                "ERR_LOG %h, expected %h under mask %h", seen, expected, mask));
    if (!check_line) return;
    apb.read_expect(ewh_apb_driver::ErrLogLineOffset, line[31:0]);
    apb.read_expect(ewh_apb_driver::ErrLogLineHighOffset, 32'(line[LineAddrWidth-1:32]));
  endtask

  task expect_log_empty(int core);
    logic [31:0] seen;
    env.apb[core].read_value(ewh_apb_driver::ErrLogOffset, seen);
    if (seen[31])
      env.error($sformatf("core %0d log", core), $sformatf("ERR_LOG %h holds an error", seen));
  endtask

  task expect_irq(int core, bit level, string when);
    if (!ErrIrqProbed) begin
      env.error("test", "err_irq_o of ewh_l1d is not in this build");
      return;
    end
    env.wait_cycles(3);
    if (err_irq[core] !== level)
      env.error($sformatf("core %0d interrupt", core), $sformatf(
                "err_irq_o %b %s, expected %b", err_irq[core], when, level));
  endtask

  function void expect_abort(int core, int thread, abort_cause_e cause, line_addr_t line,
                             int count);
    ewh_core_driver driver = env.cores[core];
    ewh_abort_note  last = null;
    foreach (driver.abort_log[i])
    if (driver.abort_log[i].thread == thread) last = driver.abort_log[i];
    if (driver.thread_aborts[thread][cause] != count)
      env.error("test", $sformatf(
                "core %0d thread %0d took %0d aborts of cause %s, expected %0d",
                core,
                thread,
                driver.thread_aborts[thread][cause],
                cause.name(),
                count
                ));
    else if (count > 0 && (last == null || last.cause != cause || last.line != line))
      env.error("test", $sformatf(
                "core %0d thread %0d last abort %s line %h, expected %s line %h",
                core,
                thread,
                last == null ? "none" : last.cause.name(),
                last == null ? '0 : last.line,
                cause.name(),
                line
                ));
  endfunction

  // The stored codeword of a word after its scrub: a clean code, the poison bit, and the value
  // unless the word is poisoned. The scrub is given the bound of a lone scrub first.
  task expect_scrubbed(int core, line_addr_t line, int word, bit poisoned, logic [63:0] value);
    logic [DataCodeWidth-1:0] code;
    env.wait_cycles(12 + int'(DefaultCfg.ReserveWait));
    if (env.backdoor == null || !env.backdoor.read_data(core, line, word, code)) begin
      env.error("test", $sformatf("backdoor finds no way of line %h in core %0d", line, core));
      return;
    end
    if (data_syndrome(code) != '0 || code[WordWidth] != poisoned ||
        (!poisoned && code[WordWidth-1:0] != value))
      env.error("test", $sformatf(
                "core %0d line %h word %0d stored as %h (syndrome %h) after its scrub, expected %s",
                core,
                line,
                word,
                code,
                data_syndrome(
                    code
                ),
                poisoned ? "a poisoned word with a clean code" : $sformatf("%h with a clean code", value)
                ));
  endtask

  function void expect_hit(ewh_op op, int port);
    if (!op.answered || op.latency != HitLatency || op.answered_port != port)
      env.error("test", $sformatf(
                "load %h answered %0d after %0d cycles on port %0d, expected a hit on port %0d",
                op.addr,
                op.answered,
                op.latency,
                op.answered_port,
                port
                ));
  endfunction
endclass

// one flipped bit in a word a load uses: right data in 4 cycles, counter, log, status,
// interrupt and write-1-to-clear
class test_ecc_corrected_load extends ewh_ecc_test;
  int port;

  function new(ewh_env env, int port);
    super.new(env);
    this.port = port;
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + line_addr_t'(port);
    // a data bit on port 0, the poison bit on port 1
    int code_bit = port == 0 ? 17 : WordWidth;
    int word = 2;
    logic [31:0] expected;
    ewh_apb_driver apb = env.apb[0];
    ewh_script steps;

    apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, 32'h1);
    apb.read_expect(ewh_apb_driver::ErrIrqEnableOffset, 32'h1);
    own_line(0, line);
    plant(0, line, word / 2, 0, code_bit);
    expect_counters(0, 0, 0, 0, 0);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    expect_irq(0, 0, "before the flipped word was read");

    steps = script(0);
    steps.load_on(port, word_addr(line, word));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(line, word);
    run_script(steps);
    expect_hit(steps.ops[0], port);
    expect_counters(0, 0, 0, 1, 0);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h1);
    expected = log_value(0, CopyLoad0, 0, 1, set_of(line), '0, word, flip_syndrome(code_bit, 0));
    expect_log(0, expected, DataOpen, line);
    expect_irq(0, 1, "after a corrected error with CORRECTED enabled");

    // the load's scrub has written the word back corrected
    expect_scrubbed(0, line, word, 0, word_value(line, word));

    // write 1 to clear, then the same word again, which finds no error
    apb_write(0, ewh_apb_driver::ErrStatusOffset, 32'h1);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    expect_irq(0, 0, "after CORRECTED was cleared");
    apb_write(0, ewh_apb_driver::ErrLogOffset, 32'h0);
    expect_log(0, expected, DataOpen, line);
    apb_write(0, ewh_apb_driver::ErrLogOffset, LogValid);
    expect_log_empty(0);

    steps = script(0);
    steps.load_on(port, word_addr(line, word));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(line, word);
    run_script(steps);
    expect_hit(steps.ops[0], port);
    expect_counters(0, 0, 0, 1, 0);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    expect_log_empty(0);
    expect_irq(0, 0, "after a load of the scrubbed word");

    // a new flip of the same word is found again
    plant(0, line, word / 2, 0, code_bit);
    steps = script(0);
    steps.load_on(port, word_addr(line, word));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(line, word);
    run_script(steps);
    expect_hit(steps.ops[0], port);
    expect_counters(0, 0, 0, 2, 0);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h1);
    expect_log(0, expected, DataOpen, line);
    expect_irq(0, 1, "after the second corrected error");
    apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, 32'h0);
    expect_irq(0, 0, "with CORRECTED set and its enable cleared");

    // the other cores saw nothing
    for (int c = 1; c < Cores; c++) begin
      expect_counters(c, 0, 0, 0, 0);
      env.apb[c].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    end
    finish();
  endtask
endclass

// two flipped bits in a word: a plain load gets LoadError with data zero and the other word of
// the chunk its value; the flush carries the word to the home node as poisoned
class test_ecc_uncorrected_plain extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 8;
    ewh_apb_driver apb = env.apb[0];
    ewh_script steps;

    own_line(0, line);
    plant(0, line, 0, 1, 3, 40);
    expect_counters(0, 0, 0, 0, 0);

    steps = script(0);
    steps.load_error(word_addr(line, 0));
    steps.load_expect(word_addr(line, 1), SizeDouble, word_value(line, 1));
    run_script(steps);
    // the line is in M, so the scrub keeps it and writes the word back poisoned, which the next
    // load meets as data known lost and no error
    expect_scrubbed(0, line, 0, 1, '0);
    expect_scrubbed(0, line, 1, 0, word_value(line, 1));
    steps = script(0);
    steps.load_error(word_addr(line, 0) + 5, SizeByte);
    run_script(steps);
    expect_counters(0, 0, 0, 0, 1);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h2);
    expect_log(0, log_value(
               0, CopyLoad0, 1, 1, set_of(line), '0, 0, flip_syndrome(3, 0) ^ flip_syndrome(40, 0)),
               DataOpen, line);
    finish();
    if (env.home.line_poison(line) != 8'h01)
      env.error("test", $sformatf(
                "home node holds poison %b for line %h after the flush, expected word 0 only",
                env.home.line_poison(
                    line
                ),
                line
                ));
  endtask
endclass

// two flipped bits under a transactional load: the thread aborts with cause error and the line
class test_ecc_uncorrected_tx extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 16;
    logic [31:0] uncorrected;
    ewh_script steps;

    own_line(0, line);
    plant(0, line, 1, 1, 0, 64);

    steps = script(0);
    steps.tx_begin();
    steps.load(word_addr(line, 3));
    steps.load(word_addr(line, 2));
    steps.tx_commit(1, 0);
    run_script(steps);
    expect_abort(0, 0, CauseError, line, 1);
    env.apb[0].read_expect(env.apb[0].aborts_offset(0, CauseError), 32'd1);
    env.apb[0].read_expect(env.apb[0].aborts_offset(1, CauseError), 32'd0);
    // the load may be reissued after its replay before the abort reaches the core
    env.apb[0].read_value(ewh_apb_driver::ErrDataUncorrectedOffset, uncorrected);
    if (uncorrected < 1 || uncorrected > 2)
      env.error("test", $sformatf(
                "ERR_DATA_UNCORRECTED %0d after one transactional load of a lost word", uncorrected
                ));
    expect_counters(0, 0, 0, 0, uncorrected);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, uncorrected > 1 ? 32'hA : 32'h2);

    // the word stays lost for plain loads as well, poisoned by the scrub of the line in M
    expect_scrubbed(0, line, 2, 1, '0);
    steps = script(0);
    steps.load_error(word_addr(line, 2));
    steps.load_expect(word_addr(line, 3), SizeDouble, word_value(line, 3));
    run_script(steps);
    expect_counters(0, 0, 0, 0, uncorrected);
    finish();
  endtask
endclass

// A lost word leaves core 0 by a snoop or an eviction and reaches another core through the home
// node as a poisoned word; every other word of the line keeps its value.
class test_ecc_poison_transfer extends ewh_ecc_test;
  bit evict;

  function new(ewh_env env, bit evict);
    super.new(env);
    this.evict = evict;
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + (evict ? 32 : 24);
    int word = 4;
    ewh_script steps;

    own_line(0, line);
    plant(0, line, word / 2, 1, 10, 11);

    if (evict) begin
      // lines of the same set, loaded by the owner until the home node holds the write-back
      steps = script(0);
      for (int i = 1; i <= 24; i++) steps.load(line_base(line + line_addr_t'(i * Sets)));
      run_script(steps, 50000);
      if (env.home.line_poison(line) != 8'(1 << word))
        env.error("test", $sformatf(
                  "home node poison %b for line %h after the owner's evictions, expected word %0d",
                  env.home.line_poison(
                      line
                  ),
                  line,
                  word
                  ));
    end

    // core 1 takes the line, the poisoned word gives LoadError and the others their values
    steps = script(2);
    steps.load_error(word_addr(line, word));
    for (int w = 0; w < WordsPerLine; w++)
      if (w != word) steps.load_expect(word_addr(line, w), SizeDouble, word_value(line, w));
    run_script(steps);
    if (!evict && env.home.line_poison(line) != 8'(1 << word))
      env.error("test", $sformatf(
                "home node poison %b for line %h after the snoop, expected word %0d",
                env.home.line_poison(
                    line
                ),
                line,
                word
                ));

    // core 2 from the home node, then a whole-word store of core 1 clears the poison for all
    steps = script(4);
    steps.load_error(word_addr(line, word));
    run_script(steps);
    steps = script(2);
    steps.store(word_addr(line, word), 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210, 16'h00FF);
    steps.fence();
    run_script(steps);
    steps = script(4);
    steps.load_expect(word_addr(line, word), SizeDouble, 64'hFEDC_BA98_7654_3210);
    run_script(steps);
    steps = script(0);
    steps.load_expect(word_addr(line, word), SizeDouble, 64'hFEDC_BA98_7654_3210);
    run_script(steps);

    // the lost word was counted where it was found, a poisoned word with a clean code elsewhere
    // is data and no error
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h2);
    for (int c = 1; c < Cores; c++) begin
      expect_counters(c, 0, 0, 0, 0);
      env.apb[c].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    end
    finish();
    if (env.home.line_poison(line) != 0)
      env.error("test", $sformatf(
                "home node poison %b for line %h after the whole-word store",
                env.home.line_poison(
                    line
                ),
                line
                ));
  endtask
endclass

// poison that the home node holds reaches the core with the fill: plain loads get LoadError,
// a transactional load aborts its thread, and poison is no error of the cache
class test_ecc_poison_fill extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 40;
    line_addr_t other = BaseLine + 41;
    ewh_script  steps;

    env.home.preset_poison(line, 8'b1000_0010);
    env.home.preset_poison(other, 8'b0000_0001);

    steps = script(0);
    steps.load_error(word_addr(line, 1));
    steps.load_error(word_addr(line, 7) + 4, SizeWord);
    for (int w = 0; w < WordsPerLine; w++) if (w != 1 && w != 7) steps.load(word_addr(line, w));
    run_script(steps);

    // a hit and a miss transactional load of a poisoned word
    steps = script(1);
    steps.tx_begin();
    steps.load(word_addr(line, 0));
    steps.load(word_addr(line, 1));
    steps.tx_commit(1, 0);
    steps.tx_begin();
    steps.load(word_addr(other, 0));
    steps.tx_commit(1, 0);
    run_script(steps);
    expect_abort(0, 1, CauseError, other, 2);
    env.apb[0].read_expect(env.apb[0].aborts_offset(1, CauseError), 32'd2);
    begin
      ewh_abort_note first = null;
      foreach (env.cores[0].abort_log[i])
      if (env.cores[0].abort_log[i].thread == 1 && first == null) first = env.cores[0].abort_log[i];
      if (first == null || first.line != line)
        env.error(
            "test", $sformatf(
            "first error abort names line %h, expected %h", first == null ? '0 : first.line, line));
    end

    expect_counters(0, 0, 0, 0, 0);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    expect_log_empty(0);
    finish();
    if (env.home.line_poison(line) != 8'b1000_0010 || env.home.line_poison(other) != 8'b1)
      env.error("test", $sformatf(
                "home node poison %b and %b after the flush, expected 10000010 and 00000001",
                env.home.line_poison(
                    line
                ),
                env.home.line_poison(
                    other
                )
                ));
  endtask
endclass

// a store of all 8 bytes clears a word's poison, plain or transactional at its commit; an aborted
// transaction's store and a partial store leave it
class test_ecc_store_clears_poison extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 48;
    ewh_script  steps;

    env.home.preset_poison(line, 8'b1010_1010);
    steps = script(0);
    steps.store(word_addr(line, 1), 128'h1111_2222_3333_4444_0000_0000_0000_0000, 16'hFF00);
    steps.fence();
    steps.load_expect(word_addr(line, 1), SizeDouble, 64'h1111_2222_3333_4444);
    steps.tx_begin();
    steps.store(word_addr(line, 3), 128'h5555_6666_7777_8888_0000_0000_0000_0000, 16'hFF00);
    steps.tx_commit(1, 0);
    steps.fence();
    steps.load_expect(word_addr(line, 3), SizeDouble, 64'h5555_6666_7777_8888);
    steps.tx_begin();
    steps.store(word_addr(line, 5), 128'h9999_AAAA_BBBB_CCCC_0000_0000_0000_0000, 16'hFF00);
    steps.tx_abort(8'h21);
    steps.fence();
    steps.load_error(word_addr(line, 5));
    steps.store(word_addr(line, 7), 128'hDDDD_EEEE_0000_0000_0000_0000_0000_0000, 16'hF000);
    steps.fence();
    steps.load_error(word_addr(line, 7));
    steps.load_error(word_addr(line, 7) + 4, SizeWord);
    run_script(steps);
    expect_abort(0, 0, CauseExplicit, '0, 1);

    // another core sees the same from the home node
    steps = script(2);
    steps.load_expect(word_addr(line, 1), SizeDouble, 64'h1111_2222_3333_4444);
    steps.load_expect(word_addr(line, 3), SizeDouble, 64'h5555_6666_7777_8888);
    steps.load_error(word_addr(line, 5));
    steps.load_error(word_addr(line, 7));
    run_script(steps);
    expect_counters(0, 0, 0, 0, 0);
    expect_counters(1, 0, 0, 0, 0);
    finish();
    if (env.home.line_poison(line) != 8'b1010_0000)
      env.error("test", $sformatf(
                "home node poison %b for line %h after the flush, expected 10100000",
                env.home.line_poison(
                    line
                ),
                line
                ));
  endtask
endclass

// the injection register: fields, PSLVERR on an index past the code, one bit corrected, two
// uncorrectable, a tag check bit reported by the lookups, ARMED clearing itself
class test_ecc_inject_register extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 56;
    line_addr_t fresh = BaseLine + 57;
    ewh_apb_driver apb = env.apb[0];
    logic [31:0] value;
    ewh_script steps;

    apb.read_expect(ewh_apb_driver::ErrInjectOffset, 32'h0);
    arm(0, 0, 0, DataCodeWidth, 0, 1);
    arm(0, 0, 1, 0, DataCodeWidth, 1);
    arm(0, 0, 0, 127, 0, 1);
    arm(0, 1, 0, TagCodeWidth, 0, 1);
    arm(0, 1, 1, 1, TagCodeWidth, 1);
    apb.read_expect(ewh_apb_driver::ErrInjectOffset, 32'h0);

    own_line(0, line);

    // top check bit of the data code, read back before it is applied
    arm(0, 0, 0, DataCodeWidth - 1);
    apb.read_expect(ewh_apb_driver::ErrInjectOffset, inject_value(0, 0, DataCodeWidth - 1, 0));
    plant(0, line, 0, 0, DataCodeWidth - 1);
    steps = script(0);
    steps.load_expect(word_addr(line, 0), SizeDouble, word_value(line, 0));
    run_script(steps);
    expect_counters(0, 0, 0, 1, 0);
    expect_log(0, log_value(
               0, CopyLoad0, 0, 1, set_of(line), '0, 0, flip_syndrome(DataCodeWidth - 1, 0)),
               DataOpen, line);

    // payload bit 0 and the top check bit
    apb_write(0, ewh_apb_driver::ErrLogOffset, LogValid);
    plant(0, line, 3, 1, 0, DataCodeWidth - 1);
    steps = script(0);
    steps.load_error(word_addr(line, 6));
    steps.load_expect(word_addr(line, 7), SizeDouble, word_value(line, 7));
    run_script(steps);
    expect_counters(0, 0, 0, 1, 1);
    expect_log(0, log_value(
               0,
               CopyLoad0,
               1,
               1,
               set_of(
                   line
               ),
               '0,
               6,
               flip_syndrome(
                   0, 0
               ) ^ flip_syndrome(
                   DataCodeWidth - 1, 0)
               ), DataOpen, line);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h3);

    // a tag check bit on the next install, seen by every later lookup of the set
    apb_write(0, ewh_apb_driver::ErrStatusOffset, 32'h1F);
    apb_write(0, ewh_apb_driver::ErrLogOffset, LogValid);
    arm(0, 1, 0, TagWidth + 2);
    steps = script(0);
    steps.load(line_base(fresh));
    steps.fence();
    steps.load_on(0, line_base(fresh) + 8);
    steps.load_on(1, line_base(fresh) + 16);
    run_script(steps);
    wait_applied(0, "the tag of the next install");
    apb.read_value(ewh_apb_driver::ErrTagCorrectedOffset, value);
    if (value < 2)
      env.error(
          "test", $sformatf(
          "ERR_TAG_CORRECTED %0d after two lookups of a set with a flipped tag check bit", value));
    apb.read_expect(ewh_apb_driver::ErrTagUncorrectedOffset, 32'h0);
    apb.read_value(ewh_apb_driver::ErrLogOffset, value);
    if (!value[31] || !value[0] || value[3] || value[11:5] != 7'(set_of(
            fresh
        )) || value[25:18] != flip_syndrome(
            TagWidth + 2, 1
        ))
      env.error("test", $sformatf(
                "ERR_LOG %h after a tag check bit flip in set %0d, expected a corrected tag error with syndrome %h",
                value,
                set_of(
                    fresh
                ),
                flip_syndrome(
                    TagWidth + 2, 1
                )
                ));
    apb.read_value(ewh_apb_driver::ErrStatusOffset, value);
    if (value[0] != 1 || value[2:1] != 0)
      env.error("test", $sformatf("ERR_STATUS %h after a tag check bit flip", value));
    finish();
  endtask
endclass

// the log keeps the first error while VALID is set, a later one sets LOG_OVERFLOW, clearing
// VALID re-arms it
class test_ecc_log_overflow extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 64;
    ewh_apb_driver apb = env.apb[0];
    logic [31:0] first, second;
    ewh_script steps;

    own_line(0, line);
    plant(0, line, 0, 0, 5);
    plant(0, line, 1, 0, 66);
    first  = log_value(0, CopyLoad0, 0, 1, set_of(line), '0, 0, flip_syndrome(5, 0));
    second = log_value(0, CopyLoad0, 0, 1, set_of(line), '0, 2, flip_syndrome(66, 0));

    steps  = script(0);
    steps.load_expect(word_addr(line, 0), SizeDouble, word_value(line, 0));
    run_script(steps);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h1);
    expect_log(0, first, DataOpen, line);
    steps = script(0);
    steps.load_expect(word_addr(line, 2), SizeDouble, word_value(line, 2));
    run_script(steps);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h9);
    expect_log(0, first, DataOpen, line);
    expect_counters(0, 0, 0, 2, 0);

    // writing 0 changes nothing, writing VALID re-arms
    apb_write(0, ewh_apb_driver::ErrLogOffset, 32'h0);
    expect_log(0, first, DataOpen, line, 0);
    apb_write(0, ewh_apb_driver::ErrStatusOffset, 32'h8);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h1);
    apb_write(0, ewh_apb_driver::ErrLogOffset, LogValid);
    expect_log_empty(0);
    // the word was scrubbed after its load, so it is flipped again
    plant(0, line, 1, 0, 66);
    steps = script(0);
    steps.load_expect(word_addr(line, 2), SizeDouble, word_value(line, 2));
    run_script(steps);
    expect_log(0, second, DataOpen, line);
    apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h1);
    expect_counters(0, 0, 0, 3, 0);
    finish();
  endtask
endclass

// Loads, stores and a transaction from the first cycle after reset, into macros that nothing has
// written: invalid ways and unused words report nothing.
class test_ecc_reset_first_access extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.load_idle_percent  = 0;
    cfg.store_idle_percent = 0;
  endfunction

  virtual task body();
    ewh_script steps[Agents];
    env.reset_assert();
    env.wait_cycles(4);
    for (int agent = 0; agent < Agents; agent++) begin
      line_addr_t line = BaseLine + line_addr_t'(72 + 9 * agent);
      steps[agent] = script(agent);
      steps[agent].load(line_base(line));
      steps[agent].load(line_base(line) + 40);
      steps[agent].store(line_base(line) + 16, chunk_value(line, 1), 16'h0F0F);
      steps[agent].tx_begin();
      steps[agent].load(line_base(line + 1) + 8);
      steps[agent].store(line_base(line + 2) + 48, chunk_value(line, 3), 16'h00FF);
      steps[agent].tx_commit();
      steps[agent].load(line_base(line) + 24);
      submit(steps[agent]);
    end
    env.reset_release();
    run_programs(20000);
    env.wait_quiet(20000);
    for (int c = 0; c < Cores; c++) begin
      expect_counters(c, 0, 0, 0, 0);
      env.apb[c].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
      expect_log_empty(c);
    end
    finish();
  endtask
endclass

// One flipped tag check bit in one copy, reported by the lookup port of that copy. The lookup is
// not used, so the load replays until the tag scrub has rewritten the way, and every lookup that
// finds the flip reports it. The next load of the line hits.
class test_ecc_tag_flip extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 80;
    way_t way;
    ewh_script steps;
    tag_copy_e copies[2] = '{CopyLoad0, CopyLoad1};
    int reports = 0;

    if (env.backdoor == null) begin
      env.error("test", "the testbench has no array backdoor");
      return;
    end
    steps = script(0);
    steps.load(line_base(line));
    run_script(steps);
    if (!env.backdoor.find_way(0, line, way)) begin
      env.error("test", $sformatf("backdoor finds no way of line %h in core 0", line));
      return;
    end
    foreach (copies[p]) begin
      int code_bit = TagWidth + 1 + p;
      if (!env.backdoor.flip_tag(0, copies[p], set_of(line), way, code_bit))
        env.error("test", "backdoor tag flip refused");
      steps = script(0);
      steps.load_on(p, line_base(line) + 8);
      steps.fence();
      steps.load_on(p, line_base(line) + 16);
      run_script(steps);
      if (!steps.ops[0].answered || steps.ops[0].replays < 1)
        env.error("test", $sformatf(
                  "load of line %h on port %0d with a tag error: answered %0d after %0d replays",
                  line,
                  p,
                  steps.ops[0].answered,
                  steps.ops[0].replays
                  ));
      expect_hit(steps.ops[2], p);
      reports += steps.ops[0].replays;
      env.apb[0].read_expect(ewh_apb_driver::ErrTagCorrectedOffset, 32'(reports));
      // every report after the logged one sets LOG_OVERFLOW
      env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset,
                             (steps.ops[0].replays > 1) ? 32'h9 : 32'h1);
      expect_log(0, log_value(1, copies[p], 0, 0, set_of(line), way, 0, flip_syndrome(code_bit, 1)),
                 TagOpen, line, 0);
      apb_write(0, ewh_apb_driver::ErrLogOffset, LogValid);
      apb_write(0, ewh_apb_driver::ErrStatusOffset, 32'h9);
    end
    expect_counters(0, reports, 0, 0, 0);
    finish();
  endtask
endclass

// A dirty line outside any write set keeps its place when a transaction that read it finds a
// lost word: the thread aborts, and another core gets the word poisoned and the seven others
// with the plain stores' values.
class test_ecc_dirty_line_kept extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 88;
    int         word = 6;
    ewh_script  steps;

    own_line(0, line);
    plant(0, line, word / 2, 1, 20, 70);
    steps = script(0);
    steps.tx_begin();
    steps.load(word_addr(line, 0));
    steps.fence();
    steps.load(word_addr(line, word));
    steps.tx_commit(1, 0);
    run_script(steps);
    expect_abort(0, 0, CauseError, line, 1);

    steps = script(2);
    steps.load_error(word_addr(line, word));
    for (int w = 0; w < WordsPerLine; w++)
      if (w != word) steps.load_expect(word_addr(line, w), SizeDouble, word_value(line, w));
    run_script(steps);
    if (env.home.line_poison(line) != 8'(1 << word))
      env.error("test", $sformatf(
                "home node poison %b for line %h after the snoop, expected word %0d",
                env.home.line_poison(
                    line
                ),
                line,
                word
                ));
    finish();
  endtask
endclass

// Two flipped bits in a word of a clean line: the plain load replays instead of LoadError, the
// scrub drops the line, and the load sent again refetches the word from the home node.
class test_ecc_scrub_clean_refetch extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 96;
    int word = 3;
    logic [511:0] home_data;
    longint unsigned reads_before;
    way_t way;
    ewh_script steps;

    if (env.backdoor == null) begin
      env.error("test", "the testbench has no array backdoor");
      return;
    end
    home_data = env.home.line_data(line);
    steps = script(0);
    steps.load_expect(word_addr(line, 0), SizeDouble, home_data[0+:64]);
    run_script(steps);
    if (!env.backdoor.find_way(0, line, way)) begin
      env.error("test", $sformatf("backdoor finds no way of line %h in core 0", line));
      return;
    end
    void'(env.backdoor.flip_data(0, line, word, 7));
    void'(env.backdoor.flip_data(0, line, word, 30));
    reads_before = home_reads();

    steps = script(0);
    steps.load_expect(word_addr(line, word), SizeDouble, home_data[64*word+:64]);
    steps.load_expect(word_addr(line, word - 1), SizeDouble, home_data[64*(word-1)+:64]);
    run_script(steps);
    if (steps.ops[0].replays < 1)
      env.error("test", "the load of the lost word of a clean line was not replayed");
    if (home_reads() <= reads_before)
      env.error("test", $sformatf("line %h was not fetched again after its scrub", line));
    // a replay that comes back before the scrub finds the word again and is counted again
    begin
      logic [31:0] uncorrected;
      logic [31:0] status;
      env.apb[0].read_value(ewh_apb_driver::ErrDataUncorrectedOffset, uncorrected);
      if (uncorrected < 1 || uncorrected > 4)
        env.error("test", $sformatf("ERR_DATA_UNCORRECTED %0d after the lost word of a clean line",
                                    uncorrected));
      expect_counters(0, 0, 0, 0, uncorrected);
      env.apb[0].read_value(ewh_apb_driver::ErrStatusOffset, status);
      if (status[1] != 1 || status[0] != 0)
        env.error("test", $sformatf("ERR_STATUS %h after the lost word of a clean line", status));
    end
    expect_scrubbed(0, line, word, 0, home_data[64*word+:64]);
    expect_abort(0, 0, CauseError, '0, 0);
    finish();
  endtask

  function longint unsigned home_reads();
    longint unsigned total = 0;
    foreach (env.home.requests[op]) total += env.home.requests[op];
    return total;
  endfunction
endclass

// A corrected word of a clean line in both threads' read sets: its scrub aborts no one, is
// refused by no one and sends nothing to the home node, under either policy.
class test_ecc_scrub_read_sets extends ewh_ecc_test;
  bit older_wins;

  function new(ewh_env env, bit older_wins);
    super.new(env);
    this.older_wins = older_wins;
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 104 + line_addr_t'(older_wins);
    int word = 5;
    logic [511:0] home_data;
    longint unsigned requests_before;
    ewh_script first;
    ewh_script second;

    set_modes(older_wins, 0, 0);
    home_data = env.home.line_data(line);
    first = script(0);
    first.load(word_addr(line, 0));
    run_script(first);
    if (!env.backdoor.flip_data(0, line, word, 40)) begin
      env.error("test", $sformatf("backdoor finds no way of line %h in core 0", line));
      return;
    end
    requests_before = home_requests();

    // thread 0 reads the flipped word while both threads hold R on the line
    first = script(0);
    first.tx_begin();
    first.load(word_addr(line, 0));
    first.signal(1);
    first.wait_for(2);
    first.load_expect(word_addr(line, word), SizeDouble, home_data[64*word+:64]);
    first.delay(80);
    first.tx_commit(1, 0);
    second = script(1);
    second.wait_for(1);
    second.tx_begin();
    second.load(word_addr(line, 1));
    second.signal(2);
    second.delay(120);
    second.tx_commit(1, 0);
    submit(first);
    submit(second);
    run_programs(20000);
    env.wait_quiet(20000);

    expect_scrubbed(0, line, word, 0, home_data[64*word+:64]);
    for (int thread = 0; thread < 2; thread++)
    for (int cause = 0; cause < 8; cause++)
    if (env.cores[0].thread_aborts[thread][cause] != 0)
      env.error("test", $sformatf(
                "thread %0d took %0d aborts of cause %0d around a scrub",
                thread,
                env.cores[0].thread_aborts[thread][cause],
                cause
                ));
    if (home_requests() != requests_before)
      env.error("test", $sformatf(
                "%0d requests reached the home node around a scrub of a line already held",
                home_requests() - requests_before));
    expect_counters(0, 0, 0, 1, 0);
    finish();
  endtask

  function longint unsigned home_requests();
    longint unsigned total = 0;
    foreach (env.home.requests[op]) total += env.home.requests[op];
    return total;
  endfunction
endclass

// A scrub whose macro both load ports read in every cycle still gets its slots by reserving it,
// within the bound of a lone scrub.
class test_ecc_scrub_load_stream extends ewh_ecc_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent = 0;
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 112;
    // the same macro, another row: the set four higher, the same chunk
    line_addr_t busy = line + 4;
    int word = 2;
    logic [511:0] home_data;
    ewh_script first;
    ewh_script second;
    longint found;

    home_data = env.home.line_data(line);
    first = script(0);
    first.load(word_addr(line, 0));
    first.load(word_addr(busy, word));
    run_script(first);
    if (!env.backdoor.flip_data(0, line, word, 12)) begin
      env.error("test", $sformatf("backdoor finds no way of line %h in core 0", line));
      return;
    end

    first = script(0);
    first.load_on(0, word_addr(line, word));
    first.signal(3);
    for (int i = 0; i < 300; i++) first.load_on(0, word_addr(busy, word));
    second = script(1);
    for (int i = 0; i < 300; i++) second.load_on(1, word_addr(busy, word + 1));
    submit(first);
    submit(second);
    wait_flag(3);
    found = env.cycle;
    // the report leaves four cycles after the load's acceptance, and the scrub writes within
    // ReserveWait plus five cycles of it
    env.wait_cycles(12 + int'(DefaultCfg.ReserveWait));
    if (env.all_finished())
      env.error("test", "the load stream ended before the scrub was checked");
    check_now(line, word, home_data[64*word+:64], found);
    run_programs(20000);
    env.wait_quiet(20000);
    expect_counters(0, 0, 0, 1, 0);
    finish();
  endtask

  function void check_now(line_addr_t line, int word, logic [63:0] value, longint found);
    logic [DataCodeWidth-1:0] code;
    if (!env.backdoor.read_data(0, line, word, code)) begin
      env.error("test", $sformatf("backdoor finds no way of line %h in core 0", line));
      return;
    end
    if (data_syndrome(code) != '0 || code[WordWidth-1:0] != value)
      env.error("test", $sformatf(
                "word %0d of line %h stored as %h in cycle %0d, %0d cycles after its load, under a load stream",
                word,
                line,
                code,
                env.cycle,
                env.cycle - found
                ));
  endfunction
endclass
