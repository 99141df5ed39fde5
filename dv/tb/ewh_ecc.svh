// reference Hsiao columns, built from the rule in the specification rather than from the
// package functions, so that a change to either shows up as a syndrome mismatch
function automatic logic [MaxCheckWidth-1:0] reference_column(int unsigned index,
                                                              int unsigned check_width);
  logic [MaxCheckWidth-1:0] columns[$];
  for (int unsigned weight = 3; weight <= check_width; weight += 2)
  for (int unsigned value = 0; value < (1 << check_width); value++)
  if ($countones(value) == weight) columns.push_back(MaxCheckWidth'(value));
  if (index >= columns.size()) return '0;
  return columns[index];
endfunction

// syndrome of a single flip of one codeword bit: payload bits first, then check bits
function automatic logic [MaxCheckWidth-1:0] flip_syndrome(int unsigned code_bit, bit tag);
  int unsigned payload = tag ? TagWidth : DataPayloadWidth;
  int unsigned check = tag ? TagCheckWidth : DataCheckWidth;
  if (code_bit < payload) return reference_column(code_bit, check);
  return MaxCheckWidth'(1) << (code_bit - payload);
endfunction

// syndrome of a stored data codeword: the columns of the payload bits set, and the check bits
function automatic logic [MaxCheckWidth-1:0] data_syndrome(logic [DataCodeWidth-1:0] code);
  logic [MaxCheckWidth-1:0] syndrome = '0;
  for (int unsigned bit_index = 0; bit_index < DataPayloadWidth; bit_index++)
  if (code[bit_index]) syndrome ^= reference_column(bit_index, DataCheckWidth);
  syndrome ^= MaxCheckWidth'(code[DataCodeWidth-1:DataPayloadWidth]);
  return syndrome;
endfunction

// Testbench access to the stored codewords. The concrete class lives in ewh_tb_top, which
// can reach the macro models by hierarchical reference.
virtual class ewh_array_backdoor;
  // each returns 0 when the core holds no such line or way
  pure virtual function bit flip_data(int core, line_addr_t line, int word, int code_bit);
  pure virtual function bit stick_data(int core, line_addr_t line, int word, int code_bit,
                                       bit value);
  pure virtual function bit flip_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit);
  pure virtual function bit find_way(int core, line_addr_t line, output way_t way);
  pure virtual function bit read_data(int core, line_addr_t line, int word,
                                      output logic [DataCodeWidth-1:0] code);
  // by set and way, whatever the way holds
  pure virtual function void flip_data_at(int core, set_t set, way_t way, int word, int code_bit);
  pure virtual function logic [DataCodeWidth-1:0] data_code(int core, set_t set, way_t way,
                                                            int word);
  pure virtual function logic [TagCodeWidth-1:0] tag_code(int core, tag_copy_e copy, set_t set,
                                                          way_t way);
  pure virtual function mesi_e way_state(int core, set_t set, way_t way);
endclass

// syndrome of a stored data codeword, from the reference columns
function automatic logic [DataCheckWidth-1:0] code_syndrome(logic [DataCodeWidth-1:0] code);
  logic [DataCheckWidth-1:0] syndrome = code[DataCodeWidth-1:DataPayloadWidth];
  for (int unsigned i = 0; i < DataPayloadWidth; i++)
  if (code[i]) syndrome ^= DataCheckWidth'(reference_column(i, DataCheckWidth));
  return syndrome;
endfunction

// a single flip in one data word of one core, kept until the end of the run
class ewh_flip;
  int         core;
  line_addr_t line;
  int         word;
  int         code_bit;
  longint     cycle;
  // cleared once a fill of the line or a store to its chunk may have rewritten the word
  bit         standing  = 1;
endclass

// Random single flips in data words of lines a core holds. A word is flipped at most once in a
// run, so no word ever holds two flips. A hit load of a flipped word that nothing may have
// rewritten since is a read the core must have corrected.
class ewh_flip_campaign;
  ewh_env      env;
  int unsigned interval;
  ewh_flip     flips[string];
  int unsigned made               [Cores];
  int unsigned attempts;
  int unsigned certain_reads      [Cores];
  longint      last_fill[string];
  // last store of each thread to each chunk, and the last cycle its store buffer was empty
  longint      last_store[string];
  longint      empty_at           [Cores] [2];

  function new(ewh_env env, int unsigned interval);
    this.env = env;
    this.interval = interval;
  endfunction

  function string key(int core, line_addr_t line, int word);
    return $sformatf("%0d.%h.%0d", core, line, word);
  endfunction

  function line_addr_t pick_line(int core);
    ewh_tb_cfg cfg = env.cfg;
    int unsigned roll = $urandom_range(2);
    int agent = 2 * core + int'($urandom_range(1));
    if (roll == 0 && cfg.hot_lines.size() > 0)
      return cfg.hot_lines[$urandom_range(cfg.hot_lines.size()-1)];
    if (roll == 1 && cfg.shared_lines.size() > 0)
      return cfg.shared_lines[$urandom_range(cfg.shared_lines.size()-1)];
    return cfg.private_lines[agent][$urandom_range(cfg.private_lines[agent].size()-1)];
  endfunction

  function void attempt(longint now);
    int core = int'($urandom_range(Cores - 1));
    line_addr_t line = pick_line(core);
    int word = int'($urandom_range(WordsPerLine - 1));
    int code_bit = int'($urandom_range(DataCodeWidth - 1));
    string id = key(core, line, word);
    attempts++;
    if (flips.exists(id)) return;
    if (!env.backdoor.flip_data(core, line, word, code_bit)) return;
    begin
      ewh_flip flip = new();
      flip.core = core;
      flip.line = line;
      flip.word = word;
      flip.code_bit = code_bit;
      flip.cycle = now;
      // a fill beat taken shortly before, or a store still in a buffer, may yet rewrite the word
      flip.standing =
          !(last_fill.exists(key(core, line, 0)) && now - last_fill[key(core, line, 0)] < 64);
      for (int t = 0; t < 2; t++) begin
        string chunk_key = store_key(core, t, chunk_of(line_base(line) + paddr_t'(8 * word)));
        if (last_store.exists(chunk_key) && last_store[chunk_key] >= empty_at[core][t])
          flip.standing = 0;
      end
      flips[id] = flip;
      made[core]++;
    end
  endfunction

  task run();
    if (env.backdoor == null) begin
      env.error("flips", "+ecc_flip_rate given, but the testbench has no array backdoor");
      return;
    end
    while (!env.stopped) begin
      env.wait_cycles(interval);
      if (env.all_finished()) break;
      attempt(env.cycle);
    end
  endtask

  function void filled(int core, line_addr_t line);
    last_fill[key(core, line, 0)] = env.cycle;
    for (int w = 0; w < WordsPerLine; w++) begin
      string id = key(core, line, w);
      if (flips.exists(id)) flips[id].standing = 0;
    end
  endfunction

  function string store_key(int core, int thread, paddr_t chunk);
    return $sformatf("%0d.%0d.%h", core, thread, chunk);
  endfunction

  function void stored(int core, int thread, paddr_t chunk);
    last_store[store_key(core, thread, chunk)] = env.cycle;
    for (int w = 0; w < WordsPerChunk; w++) begin
      string id = key(core, line_of(chunk), int'(chunk[5:4]) * WordsPerChunk + w);
      if (flips.exists(id)) flips[id].standing = 0;
    end
  endfunction

  function void hit(int core, paddr_t addr, longint accepted);
    string id = key(core, line_of(addr), int'(addr[5:3]));
    if (flips.exists(id) && flips[id].standing && flips[id].cycle < accepted) certain_reads[core]++;
  endfunction
endclass
