class ewh_store_record;
  int unsigned         id;
  int                  agent;
  longint              order;
  longint              lo;
  longint              hi;
  paddr_t              chunk;
  logic        [127:0] data;
  logic        [ 15:0] mask;
  bit                  transactional;
  // words of the chunk that the record poisons, or clears by writing all 8 bytes
  bit          [  1:0] poison_words;
  bit          [  1:0] clear_words;

  function logic [7:0] byte_at(int index);
    return data[8*index+:8];
  endfunction
endclass

class ewh_load_record;
  int                  agent;
  paddr_t              addr;
  int                  bytes;
  logic         [63:0] data;
  longint              accepted;
  longint              responded;
  bit                  transactional;
  bit                  error;
  ewh_tx_record        tx;
  logic         [ 7:0] fixed_mask;
  logic         [63:0] fixed_data;
endclass

// one access to a line, kept to judge whether a conflict abort had a cause
class ewh_access_record;
  int           agent;
  bit           write;
  longint       accepted;
  longint       done      = Never;
  ewh_tx_record tx;
endclass

class ewh_tx_record;
  int unsigned      id;
  int               agent;
  longint           begin_accepted;
  longint           begin_responded;
  longint           commit_accepted                = -1;
  longint           commit_responded               = -1;
  ewh_load_record   reads           [          $];
  ewh_store_record  writes          [          $];
  ewh_access_record store_access    [          $];
  bit               read_lines      [line_addr_t];
  bit               write_lines     [line_addr_t];
  bit               sets            [      set_t];
  line_addr_t       device_lines    [          $];
  longint           device_accepted                = Never;
  bit               committed;
  bit               aborted;
  longint           aborted_at                     = -1;
  abort_cause_e     cause;
  // first end of the agent's transactions from begin_accepted on, over the end list so far
  int               ends_scanned;
  int unsigned      ends_resets;
  longint           first_end                      = Never;

  function void touch(line_addr_t line, bit write);
    if (write) write_lines[line] = 1;
    else read_lines[line] = 1;
    sets[set_of(line)] = 1;
  endfunction

  function bit in_footprint(line_addr_t line);
    return read_lines.exists(line) || write_lines.exists(line);
  endfunction
endclass

// each store carries the window of cycles [lo, hi] in which it became visible
// to other threads, and a read performed in [first, last] may return any write
// that could have been the latest visible one at some point of that range
class ewh_model;
  ewh_env                   env;
  ewh_store_record          history            [    paddr_t] [$];
  ewh_store_record          open_stores        [     Agents] [$];
  ewh_load_record           loads              [          $];
  ewh_tx_record             committed          [          $];
  ewh_access_record         accesses           [line_addr_t] [$];
  // the plain ones again, so that a search for a plain winner stays short
  ewh_access_record         plain_accesses     [line_addr_t] [$];
  logic             [511:0] image              [line_addr_t];
  logic             [  7:0] poison_image       [line_addr_t];
  bit                       poison_lines       [line_addr_t];
  int unsigned              next_id;
  logic             [  7:0] chunk_values       [         16] [$];

  longint unsigned          bytes_checked;
  longint unsigned          bytes_exact;
  longint unsigned          tx_bytes_checked;
  longint unsigned          line_bytes_checked;
  longint unsigned          deferred_failures;

  function new(ewh_env env);
    this.env = env;
  endfunction

  function logic [7:0] base_byte(paddr_t addr);
    line_addr_t line = line_of(addr);
    if (image.exists(line)) return image[line][8*addr[5:0]+:8];
    return initial_byte(addr);
  endfunction

  function bit base_poison(paddr_t addr);
    line_addr_t line = line_of(addr);
    return poison_image.exists(line) && poison_image[line][addr[5:3]];
  endfunction

  function bit [1:0] full_words(logic [15:0] mask);
    return {&mask[15:8], &mask[7:0]};
  endfunction

  // memory as the home node kept it becomes the new starting image
  function void rebase(logic [511:0] memory[line_addr_t], logic [7:0] poison[line_addr_t]);
    poison_image = poison;
    poison_lines.delete();
    foreach (poison[line]) if (poison[line] != 0) poison_lines[line] = 1;
    history.delete();
    foreach (open_stores[agent]) open_stores[agent].delete();
    loads.delete();
    committed.delete();
    accesses.delete();
    plain_accesses.delete();
    image = memory;
  endfunction

  function ewh_store_record plain_store(int agent, longint accepted, paddr_t chunk,
                                        logic [127:0] data, logic [15:0] mask);
    ewh_store_record record = new();
    record.id = next_id++;
    record.agent = agent;
    record.order = accepted;
    record.lo = accepted;
    record.hi = Never;
    record.chunk = chunk;
    record.data = data;
    record.mask = mask;
    record.clear_words = full_words(mask);
    history[chunk].push_back(record);
    open_stores[agent].push_back(record);
    return record;
  endfunction

  // A word whose value was lost (a double flip in a cache) reads as poisoned from some cycle
  // in [lo, hi] until a store writes all 8 of its bytes.
  function void poison_word(paddr_t addr, longint lo, longint hi);
    ewh_store_record record = new();
    record.id = next_id++;
    // no agent of its own, so that it never counts as a reader's own store
    record.agent = -2;
    record.order = lo;
    record.lo = lo;
    record.hi = hi;
    record.chunk = chunk_of(addr);
    record.mask = '0;
    record.poison_words[addr[3]] = 1;
    history[record.chunk].push_back(record);
    poison_lines[line_of(addr)] = 1;
  endfunction

  // the line was poisoned in the home node before the run
  function void preset_poison(line_addr_t line, logic [7:0] words);
    if (!poison_image.exists(line)) poison_image[line] = '0;
    poison_image[line] |= words;
    poison_lines[line] = 1;
  endfunction

  // A cache holds an uncorrectable word of the line that the home node still has intact, so an
  // error abort on it is legal although no word of the line reads as poisoned.
  function void mark_lost(line_addr_t line);
    poison_lines[line] = 1;
  endfunction

  function bit line_may_be_poisoned(line_addr_t line);
    return poison_lines.exists(line);
  endfunction

  // bit 1: the word may read as poisoned in [first, last], bit 0: it may read as clean; the
  // same window rules as the bytes, over the records that set or clear the word's poison
  function bit [1:0] poison_states(paddr_t addr, int agent, longint order, longint first,
                                   longint last);
    paddr_t chunk = chunk_of(addr);
    int word = int'(addr[3]);
    ewh_store_record own = null;
    longint limit = -1;
    bit any_before = 0;
    bit [1:0] states = '0;

    if (history.exists(chunk)) begin
      foreach (history[chunk][i]) begin
        ewh_store_record record = history[chunk][i];
        if (!record.poison_words[word] && !record.clear_words[word]) continue;
        if (record.agent == agent && record.order <= order) begin
          if (own == null || record.order > own.order ||
              (record.order == own.order && record.id > own.id))
            own = record;
        end
        if (record.hi < first) begin
          any_before = 1;
          if (record.lo > limit) limit = record.lo;
        end
      end
    end

    if (!any_before && own == null) states[base_poison(addr)?1 : 0] = 1;
    if (!history.exists(chunk)) return states;
    foreach (history[chunk][i]) begin
      ewh_store_record record = history[chunk][i];
      if (!record.poison_words[word] && !record.clear_words[word]) continue;
      if (record.lo > last) continue;
      if (any_before && record.hi < limit) continue;
      if (record.agent == agent) begin
        if (record != own) continue;
      end else if (own != null && record.hi < own.lo) continue;
      states[record.poison_words[word]?1 : 0] = 1;
    end
    return states;
  endfunction

  // every byte may still sit in the agent's own store buffer and be forwarded
  function bit own_cover(paddr_t addr, int bytes, int agent, longint order, longint first);
    for (int i = 0; i < bytes; i++) begin
      paddr_t byte_addr = addr + paddr_t'(i);
      paddr_t chunk = chunk_of(byte_addr);
      bit covered = 0;
      if (history.exists(chunk))
        foreach (history[chunk][r]) begin
          ewh_store_record record = history[chunk][r];
          if (record.agent == agent && record.order <= order && record.hi >= first &&
              record.mask[byte_addr[3:0]])
            covered = 1;
        end
      if (!covered) return 0;
    end
    return 1;
  endfunction

  // every store of the agent accepted before the cycle is visible by then
  function void stores_visible(int agent, longint cycle);
    while (open_stores[agent].size() > 0 && open_stores[agent][0].order < cycle) begin
      if (open_stores[agent][0].hi > cycle) open_stores[agent][0].hi = cycle;
      void'(open_stores[agent].pop_front());
    end
  endfunction

  function ewh_access_record log_access(line_addr_t line, int agent, bit write, longint accepted);
    ewh_access_record record = new();
    record.agent = agent;
    record.write = write;
    record.accepted = accepted;
    if (env.cores[agent/2].threads[agent%2].state == ThreadActive)
      record.tx = env.cores[agent/2].threads[agent%2].tx;
    accesses[line].push_back(record);
    if (record.tx == null) plain_accesses[line].push_back(record);
    return record;
  endfunction

  // a transactional access stays in its thread's sets until that transaction
  // ends, and a committed write until its drain, which the ports do not show
  function longint set_until(ewh_access_record access);
    longint ended = Never;
    if (access.tx == null) return access.done;
    if (!access.tx.committed && !access.tx.aborted) return Never;
    if (access.tx.committed && access.write) return Never;
    ended = first_end(access.tx);
    return ended > access.done ? ended : access.done;
  endfunction

  // The end list of a thread only grows between resets, so each transaction keeps the
  // earliest end found so far and scans only the entries added since its last call.
  function longint first_end(ewh_tx_record tx);
    ewh_core_driver core = env.cores[tx.agent/2];
    int thread = tx.agent % 2;
    int count = core.end_cycles[thread].size();
    if (tx.ends_resets != core.resets || tx.ends_scanned > count) begin
      tx.ends_resets  = core.resets;
      tx.ends_scanned = 0;
      tx.first_end    = Never;
    end
    for (int i = tx.ends_scanned; i < count; i++) begin
      longint cycle = core.end_cycles[thread][i];
      if (cycle >= tx.begin_accepted && cycle < tx.first_end) tx.first_end = cycle;
    end
    tx.ends_scanned = count;
    return tx.first_end;
  endfunction

  // is there an access of another agent that could have met the transaction on this line
  function bit conflict_source(ewh_tx_record tx, line_addr_t line, bit any_kind, longint limit);
    if (!accesses.exists(line)) return 0;
    // newest first, since a recent access is the likely source
    for (int i = accesses[line].size() - 1; i >= 0; i--) begin
      ewh_access_record access = accesses[line][i];
      if (access.agent == tx.agent) continue;
      if (access.accepted > limit) continue;
      if (set_until(access) < tx.begin_accepted) continue;
      if (access.write || any_kind || tx.write_lines.exists(line)) return 1;
    end
    return 0;
  endfunction

  // Legal values of every byte of a chunk, in two passes over its history: the thread's own
  // newest store, or else the base byte, then every store that could still be seen. The
  // callers take a chunk's bytes from chunk_values.
  function void legal_chunk(paddr_t chunk, int agent, longint order, longint first, longint last);
    ewh_store_record own[16];
    longint limit[16];
    bit any_before[16];
    int count = history.exists(chunk) ? history[chunk].size() : 0;
    ewh_store_record records[$];

    for (int b = 0; b < 16; b++) begin
      own[b] = null;
      limit[b] = -1;
      any_before[b] = 0;
      chunk_values[b].delete();
    end
    if (count > 0) records = history[chunk];
    foreach (records[i]) begin
      ewh_store_record record = records[i];
      for (int b = 0; b < 16; b++) begin
        if (!record.mask[b]) continue;
        if (record.agent == agent && record.order <= order) begin
          if (own[b] == null || record.order > own[b].order ||
              (record.order == own[b].order && record.id > own[b].id))
            own[b] = record;
        end
        if (record.hi < first) begin
          any_before[b] = 1;
          if (record.lo > limit[b]) limit[b] = record.lo;
        end
      end
    end

    for (int b = 0; b < 16; b++)
    if (!any_before[b] && own[b] == null) chunk_values[b].push_back(base_byte(chunk + paddr_t'(b)));
    foreach (records[i]) begin
      ewh_store_record record = records[i];
      if (record.lo > last) continue;
      for (int b = 0; b < 16; b++) begin
        logic [7:0] value;
        if (!record.mask[b]) continue;
        if (any_before[b] && record.hi < limit[b]) continue;
        if (record.agent == agent) begin
          if (record != own[b]) continue;
        end else if (own[b] != null && record.hi < own[b].lo) continue;
        value = record.byte_at(b);
        if (!(value inside {chunk_values[b]})) chunk_values[b].push_back(value);
      end
    end
  endfunction

  function string format_values(logic [7:0] values[$]);
    string text = "{";
    foreach (values[i]) text = {text, $sformatf("%s%02h", i == 0 ? "" : " ", values[i])};
    return {text, "}"};
  endfunction

  // returns an empty string when every byte of the load is legal; the poison of the word is
  // judged at the load's own response only
  function string check_read(ewh_load_record load, longint first, longint last, bit count,
                             bit poison = 1);
    logic [7:0] values[$];
    paddr_t values_chunk;
    bit have_chunk = 0;
    if (poison) begin
      bit [1:0] states = poison_states(load.addr, load.agent, load.accepted, first, last);
      paddr_t word = {load.addr[PaddrWidth-1:3], 3'b0};
      if (load.error && !states[1])
        return $sformatf(
            "LoadError for word %h, which holds no poisoned or uncorrectable value in cycles %0d to %0d",
            word,
            first,
            last
        );
      if (!load.error && !states[0] &&
          (load.fixed_mask | ~((8'd1 << load.bytes) - 8'd1)) != 8'hFF &&
          !own_cover(
              load.addr, load.bytes, load.agent, load.accepted, first
          ))
        return $sformatf(
            "word %h read without error, but it is poisoned in cycles %0d to %0d", word, first, last
        );
    end
    if (load.error) return "";
    for (int i = 0; i < load.bytes; i++) begin
      paddr_t addr = load.addr + paddr_t'(i);
      logic [7:0] seen = load.data[8*i+:8];
      paddr_t chunk = chunk_of(addr);
      if (load.fixed_mask[i]) begin
        if (seen !== load.fixed_data[8*i+:8])
          return $sformatf(
              "byte %h read %02h, own transactional store holds %02h",
              addr,
              seen,
              load.fixed_data[8*i+:8]
          );
        continue;
      end
      if (!have_chunk || chunk != values_chunk) begin
        legal_chunk(chunk, load.agent, load.accepted, first, last);
        values_chunk = chunk;
        have_chunk = 1;
      end
      values = chunk_values[addr[3:0]];
      if (count) begin
        bytes_checked++;
        if (values.size() == 1) bytes_exact++;
      end
      if (!(seen inside {values}))
        return $sformatf(
            "byte %h read %02h, legal %s in cycles %0d to %0d",
            addr,
            seen,
            format_values(
                values
            ),
            first,
            last
        );
    end
    return "";
  endfunction

  function string check_load(ewh_load_record load);
    loads.push_back(load);
    return check_read(load, load.accepted, load.responded, 1);
  endfunction

  // a committed transaction reads and writes as one step at its commit point
  function string commit(ewh_tx_record tx);
    string failure = "";
    logic [127:0] data[paddr_t];
    logic [15:0] mask[paddr_t];

    foreach (tx.reads[i]) begin
      if (failure == "") begin
        failure = check_read(tx.reads[i], tx.commit_accepted, tx.commit_responded, 0, 0);
        if (failure != "") failure = {"read at commit: ", failure};
      end
      tx_bytes_checked += tx.reads[i].bytes;
    end

    foreach (tx.writes[i]) begin
      ewh_store_record write = tx.writes[i];
      if (!data.exists(write.chunk)) begin
        data[write.chunk] = '0;
        mask[write.chunk] = '0;
      end
      for (int b = 0; b < 16; b++) begin
        if (write.mask[b]) data[write.chunk][8*b+:8] = write.data[8*b+:8];
      end
      mask[write.chunk] |= write.mask;
    end
    foreach (data[chunk]) begin
      ewh_store_record record = new();
      record.id = next_id++;
      record.agent = tx.agent;
      record.order = tx.commit_accepted;
      record.lo = tx.commit_accepted;
      record.hi = tx.commit_responded;
      record.chunk = chunk;
      record.data = data[chunk];
      record.mask = mask[chunk];
      record.transactional = 1;
      foreach (tx.writes[w])
      if (tx.writes[w].chunk == chunk) record.clear_words |= full_words(tx.writes[w].mask);
      history[chunk].push_back(record);
    end
    committed.push_back(tx);
    return failure;
  endfunction

  // a line that reached the home node must hold values some point in [first, last] could hold,
  // and a word carries poison only where it may be poisoned
  function string check_line(line_addr_t line, logic [511:0] data, longint first, longint last,
                             logic [7:0] poison = '0);
    logic [7:0] values[$];
    paddr_t values_chunk;
    bit have_chunk = 0;
    for (int w = 0; w < 8; w++) begin
      paddr_t addr = line_base(line) + paddr_t'(8 * w);
      bit [1:0] states = poison_states(addr, -1, -1, first, last);
      if (poison[w] && !states[1])
        return $sformatf(
            "word %h arrived poisoned, it holds no lost value in cycles %0d to %0d",
            addr,
            first,
            last
        );
      if (!poison[w] && !states[0])
        return $sformatf(
            "word %h arrived without poison, it is poisoned in cycles %0d to %0d", addr, first, last
        );
    end
    for (int i = 0; i < 64; i++) begin
      paddr_t addr = line_base(line) + paddr_t'(i);
      logic [7:0] seen = data[8*i+:8];
      if (poison[i/8]) continue;
      if (!have_chunk || chunk_of(addr) != values_chunk) begin
        legal_chunk(chunk_of(addr), -1, -1, first, last);
        values_chunk = chunk_of(addr);
        have_chunk = 1;
      end
      values = chunk_values[addr[3:0]];
      line_bytes_checked++;
      if (!(seen inside {values}))
        return $sformatf(
            "byte %h holds %02h, legal %s in cycles %0d to %0d",
            addr,
            seen,
            format_values(
                values
            ),
            first,
            last
        );
    end
    return "";
  endfunction

  // second pass with every visibility window closed as far as it will be
  function int recheck(int limit);
    int failures = 0;
    foreach (loads[i]) begin
      string failure = check_read(loads[i], loads[i].accepted, loads[i].responded, 0, 0);
      if (failure != "" && failures < limit)
        env.error("model", $sformatf(
                  "recheck of load by agent %0d accepted in cycle %0d: %s",
                  loads[i].agent,
                  loads[i].accepted,
                  failure
                  ));
      if (failure != "") failures++;
    end
    foreach (committed[i]) begin
      foreach (committed[i].reads[j]) begin
        string failure = check_read(
            committed[i].reads[j], committed[i].commit_accepted, committed[i].commit_responded, 0, 0
        );
        if (failure != "" && failures < limit)
          env.error("model", $sformatf(
                    "recheck of transaction %0d of agent %0d committed in cycle %0d: %s",
                    committed[i].id,
                    committed[i].agent,
                    committed[i].commit_accepted,
                    failure
                    ));
        if (failure != "") failures++;
      end
    end
    deferred_failures = failures;
    return failures;
  endfunction
endclass
