module ewh_tag_array
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type lookup_result_t = ewh_pkg::lookup_result_t,
    parameter type victim_t = ewh_pkg::victim_t,
    parameter type state_update_t = ewh_pkg::state_update_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned NumWays = Ways,
    localparam int unsigned Ports = LoadPorts + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic           [LoadPorts-1:0] load_lookup_i,
    input  set_t           [LoadPorts-1:0] load_set_i,
    input  tag_t           [LoadPorts-1:0] load_tag_i,
    output lookup_result_t [LoadPorts-1:0] load_result_o,
    input  logic           [LoadPorts-1:0] load_read_set_i,
    input  thread_t        [LoadPorts-1:0] load_thread_i,
    input  logic           [LoadPorts-1:0] load_touch_i,

    input  logic                            ctrl_lookup_i,
    input  set_t                            ctrl_set_i,
    input  tag_t                            ctrl_tag_i,
    output lookup_result_t                  ctrl_result_o,
    output tag_t           [   NumWays-1:0] ctrl_tags_o,
    output logic           [   NumWays-1:0] ctrl_tags_lost_o,
    input  tag_pin_t                        pin_i,
    // verilator lint_off UNUSEDSIGNAL
    // the fill path folds the thread into victim_mask_i
    input  thread_t                         victim_thread_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [   NumWays-1:0] victim_mask_i,
    input  logic           [   NumWays-1:0] retired_i,
    output victim_t                         victim_o,
    output logic           [NumThreads-1:0] candidate_write_o,
    input  state_update_t                   ctrl_update_i,
    input  set_t                            probe_set_i,
    input  way_t                            probe_way_i,
    output lookup_result_t                  probe_o,

    input  logic [LoadPorts-1:0] scrub_steal_i,
    input  set_t                 scrub_set_i,
    input  logic                 scrub_quiet_i,
    input  way_t                 scrub_way_i,
    output tag_t [    Ports-1:0] scrub_tag_o,
    output logic [    Ports-1:0] scrub_lost_o,
    output logic [    Ports-1:0] scrub_present_o,

    input logic [NumThreads-1:0] commit_i,
    input logic [NumThreads-1:0] abort_i,
    input logic [NumThreads-1:0] release_i,

    input  ecc_inject_t               inject_i,
    output logic                      inject_done_o,
    output ecc_report_t [LoadPorts:0] report_o
);

  localparam int unsigned NumSets = Sets;
  localparam int unsigned CtrlPort = LoadPorts;
  localparam int unsigned RowWidth = 64;
  localparam int unsigned WaysPerRow = 2;
  localparam int unsigned SlotBits = $clog2(WaysPerRow);
  localparam int unsigned SlotWidth = RowWidth / WaysPerRow;
  localparam int unsigned TagFiles = NumWays / WaysPerRow;

  typedef logic [NumThreads-1:0] threads_t;
  typedef logic [NumWays-1:0] ways_t;
  typedef logic [RowWidth-1:0] tag_row_t;
  typedef logic [TagCheckWidth-1:0] tag_check_t;
  typedef logic [TagCodeWidth-1:0] tag_code_t;

  typedef struct packed {
    mesi_e    state;
    threads_t read;
    threads_t write;
  } line_t;

  typedef line_t [NumWays-1:0] row_t;

  // the part of a control update that acts on the state flops of its line
  typedef struct packed {
    logic     state_write;
    mesi_e    state;
    threads_t read_set;
    threads_t read_clear;
    threads_t write_set;
    threads_t write_clear;
  } line_update_t;

  // update, load read sets, then flash, so an abort also covers a W bit set in its own cycle
  function automatic line_t line_next(line_t line, logic update_hit, line_update_t update,
                                      threads_t load_read, threads_t commit, threads_t abort,
                                      threads_t write_release);
    line_t next;
    next = line;
    if (update_hit) begin
      if (update.state_write) begin
        next.state = update.state;
      end
      next.read  = (next.read & ~update.read_clear) | update.read_set;
      next.write = (next.write & ~update.write_clear) | update.write_set;
    end
    next.read = (next.read | load_read) & ~(commit | abort);
    if ((next.write & abort) != '0) begin
      next.state = MesiI;
    end
    next.write = next.write & ~(abort | write_release);
    return next;
  endfunction

  function automatic lookup_result_t make_result(ways_t hits, row_t row);
    lookup_result_t result;
    logic [$bits(mesi_e)-1:0] state;
    result = '0;
    state = '0;
    result.hit = (hits != '0);
    for (int way = 0; way < NumWays; way++) begin
      if (hits[way]) begin
        result.way   = result.way | way_t'(way);
        state        = state | row[way].state;
        result.read  = result.read | row[way].read;
        result.write = result.write | row[way].write;
      end
    end
    result.state = mesi_e'(state);
    return result;
  endfunction

  // port 0 and 1 are the load ports, port 2 the control port
  logic [Ports-1:0] lookup;
  set_t [Ports-1:0] lookup_set;
  tag_t [Ports-1:0] compare_tag;

  // the tag scrub takes a load port's lookup in a cycle in which that port accepted nothing
  logic [Ports-1:0] quiet;

  always_comb begin
    lookup = {ctrl_lookup_i, load_lookup_i | scrub_steal_i};
    lookup_set = {ctrl_set_i, load_set_i};
    quiet = {scrub_quiet_i && ctrl_lookup_i, scrub_steal_i};
    for (int port = 0; port < LoadPorts; port++) begin
      if (scrub_steal_i[port]) begin
        lookup_set[port] = scrub_set_i;
      end
    end
  end

  assign compare_tag = {ctrl_tag_i, load_tag_i};

  line_update_t line_update;

  assign line_update = '{
          state_write: ctrl_update_i.state_write,
          state: ctrl_update_i.state,
          read_set: ctrl_update_i.read_set,
          read_clear: ctrl_update_i.read_clear,
          write_set: ctrl_update_i.write_set,
          write_clear: ctrl_update_i.write_clear
      };

  // state flops
  row_t           [  NumSets-1:0] lines_q;
  row_t           [  NumSets-1:0] lines_d;

  // C2 results and the load read sets they drive
  set_t           [    Ports-1:0] c2_set_q;
  logic           [    Ports-1:0] c2_valid_q;
  logic           [    Ports-1:0] c2_quiet_q;
  ways_t          [    Ports-1:0] hit_ways;
  lookup_result_t [    Ports-1:0] results;
  logic           [LoadPorts-1:0] read_event;
  threads_t       [LoadPorts-1:0] read_thread;

  // a lookup with a tag error sets no R bit and touches no PLRU way
  for (genvar port = 0; port < LoadPorts; port++) begin : g_read_event
    assign read_event[port] = load_read_set_i[port] && results[port].hit &&
        !results[port].tag_error;
    assign read_thread[port] = threads_t'(1) << load_thread_i[port];
  end

  // Sets and ways are decoded once per port and combined per line. The late hit and valid
  // terms go into the eight-entry way vectors, so the set decodes start from flops and fields.
  logic         [  NumSets-1:0]              update_sets;
  logic         [LoadPorts-1:0][NumSets-1:0] read_sets;
  line_update_t [  NumWays-1:0]              way_update;
  threads_t     [LoadPorts-1:0][NumWays-1:0] way_read;

  always_comb begin
    update_sets = NumSets'(1) << ctrl_update_i.set;
    for (int port = 0; port < LoadPorts; port++) begin
      read_sets[port] = NumSets'(1) << c2_set_q[port];
    end
    for (int way = 0; way < NumWays; way++) begin
      way_update[way] = '0;
      if (ctrl_update_i.valid && (ctrl_update_i.way == way_t'(way))) begin
        way_update[way] = line_update;
      end
      for (int port = 0; port < LoadPorts; port++) begin
        way_read[port][way] = (read_event[port] && hit_ways[port][way]) ? read_thread[port] : '0;
      end
    end
  end

  always_comb begin
    threads_t load_read;
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        load_read = '0;
        for (int port = 0; port < LoadPorts; port++) begin
          if (read_sets[port][set]) begin
            load_read = load_read | way_read[port][way];
          end
        end
        lines_d[set][way] = line_next(
          lines_q[set][way],
          update_sets[set],
          way_update[way],
          load_read,
          commit_i,
          abort_i,
          release_i
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
    end else begin
      lines_q <= lines_d;
    end
  end

  // state of one way by set and way, for the data scrub
  always_comb begin
    probe_o = '0;
    probe_o.hit = lines_q[probe_set_i][probe_way_i].state != MesiI;
    probe_o.way = probe_way_i;
    probe_o.state = lines_q[probe_set_i][probe_way_i].state;
    probe_o.read = lines_q[probe_set_i][probe_way_i].read;
    probe_o.write = lines_q[probe_set_i][probe_way_i].write;
  end

  // tag encode and injection, one codeword for all three copies
  logic       tag_write;
  logic       inject;
  tag_code_t  inject_flip;
  tag_check_t encoded_check;
  tag_code_t  written_code;
  tag_t       written_tag;
  tag_check_t written_check;

  assign tag_write = ctrl_update_i.valid && ctrl_update_i.tag_write;

  ewh_secded_enc #(
      .PayloadWidth(TagWidth),
      .CheckWidth  (TagCheckWidth),
      .Columns     (TagCodeColumns)
  ) u_encode (
      .payload_i(ctrl_update_i.tag),
      .check_o  (encoded_check)
  );

  always_comb begin
    for (int unsigned index = 0; index < TagCodeWidth; index++) begin
      inject_flip[index] = (inject_i.first == CodeBitWidth'(index)) ||
          (inject_i.two && (inject_i.second == CodeBitWidth'(index)));
    end
  end

  assign inject = inject_i.valid && inject_i.tag && tag_write;
  assign inject_done_o = inject;
  assign written_code = {encoded_check, ctrl_update_i.tag} ^ (inject ? inject_flip : '0);
  assign written_tag = written_code[TagWidth-1:0];
  assign written_check = written_code[TagWidth+:TagCheckWidth];

  // C1: the row of each port's set is read from the flops together with the events of the same
  // cycle, and C2 replays those events on the copy, so C2 sees the live flops without a set
  // multiplexer on its path
  row_t         [    Ports-1:0]                row_q;
  logic         [    Ports-1:0]                update_match_q;
  logic         [    Ports-1:0][LoadPorts-1:0] read_match_q;
  line_update_t                                line_update_q;
  way_t                                        update_way_q;
  logic                                        update_tag_write_q;
  tag_t                                        update_tag_q;
  tag_check_t                                  update_check_q;
  ways_t        [LoadPorts-1:0]                read_ways_q;
  threads_t     [LoadPorts-1:0]                read_thread_q;
  threads_t                                    commit_q;
  threads_t                                    abort_q;
  threads_t                                    release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= '0;
      c2_quiet_q <= '0;
      c2_set_q <= '0;
      row_q <= '0;
      update_match_q <= '0;
      read_match_q <= '0;
    end else begin
      c2_valid_q <= lookup;
      c2_quiet_q <= quiet;
      for (int port = 0; port < Ports; port++) begin
        if (lookup[port]) begin
          c2_set_q[port] <= lookup_set[port];
          row_q[port] <= lines_q[lookup_set[port]];
        end
        update_match_q[port] <= ctrl_update_i.valid && (ctrl_update_i.set == lookup_set[port]);
        for (int source = 0; source < LoadPorts; source++) begin
          read_match_q[port][source] <= read_event[source] &&
              (c2_set_q[source] == lookup_set[port]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_update_q <= '0;
      update_way_q <= '0;
      update_tag_write_q <= 1'b0;
      update_tag_q <= '0;
      update_check_q <= '0;
      read_ways_q <= '0;
      read_thread_q <= '0;
      commit_q <= '0;
      abort_q <= '0;
      release_q <= '0;
    end else begin
      line_update_q <= line_update;
      update_way_q <= ctrl_update_i.way;
      update_tag_write_q <= ctrl_update_i.tag_write;
      update_tag_q <= written_tag;
      update_check_q <= written_check;
      read_ways_q <= hit_ways[LoadPorts-1:0];
      read_thread_q <= read_thread;
      commit_q <= commit_i;
      abort_q <= abort_i;
      release_q <= release_i;
    end
  end

  row_t [Ports-1:0] row_live;

  always_comb begin
    threads_t load_read;
    for (int port = 0; port < Ports; port++) begin
      for (int way = 0; way < NumWays; way++) begin
        load_read = '0;
        for (int source = 0; source < LoadPorts; source++) begin
          if (read_match_q[port][source] && read_ways_q[source][way]) begin
            load_read = load_read | read_thread_q[source];
          end
        end
        row_live[port][way] = line_next(
          row_q[port][way],
          update_match_q[port] && (update_way_q == way_t'(way)),
          line_update_q,
          load_read,
          commit_q,
          abort_q,
          release_q
        );
      end
    end
  end

  // tag copies, written together
  logic     [TagFiles-1:0]               tag_file_write;
  tag_row_t                              tag_write_data;
  tag_row_t                              tag_write_mask;
  // verilator lint_off UNUSEDSIGNAL
  // each slot is wider than a tag
  tag_row_t [   Ports-1:0][TagFiles-1:0] tag_rdata;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    tag_write_data = '0;
    tag_write_mask = '0;
    for (int slot = 0; slot < WaysPerRow; slot++) begin
      tag_write_data[slot*SlotWidth+:TagWidth] = written_tag;
      if (ctrl_update_i.way[SlotBits-1:0] == SlotBits'(slot)) begin
        tag_write_mask[slot*SlotWidth+:TagWidth] = '1;
      end
    end
    for (int file = 0; file < TagFiles; file++) begin
      tag_file_write[file] = tag_write && ((ctrl_update_i.way >> SlotBits) == way_t'(file));
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_copy
    for (genvar file = 0; file < TagFiles; file++) begin : g_file
      ewh_regfile_1r1w #(
          .Cfg  (Cfg),
          .Rows (NumSets),
          .Width(RowWidth)
      ) u_tags (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .read_i (lookup[port]),
          .raddr_i(lookup_set[port]),
          .rdata_o(tag_rdata[port][file]),
          .write_i(tag_file_write[file]),
          .waddr_i(ctrl_update_i.set),
          .wdata_i(tag_write_data),
          .wmask_i(tag_write_mask)
      );
    end
  end

  // check bits of the eight ways of a set, one register file per copy
  tag_row_t check_write_data;
  tag_row_t check_write_mask;
  // verilator lint_off UNUSEDSIGNAL
  // the row is wider than the check bits of eight ways
  tag_row_t [Ports-1:0] check_rdata;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    check_write_data = '0;
    check_write_mask = '0;
    for (int way = 0; way < NumWays; way++) begin
      check_write_data[way*TagCheckWidth+:TagCheckWidth] = written_check;
      if (ctrl_update_i.way == way_t'(way)) begin
        check_write_mask[way*TagCheckWidth+:TagCheckWidth] = '1;
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_check_copy
    ewh_regfile_1r1w #(
        .Cfg  (Cfg),
        .Rows (NumSets),
        .Width(RowWidth)
    ) u_checks (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (lookup[port]),
        .raddr_i(lookup_set[port]),
        .rdata_o(check_rdata[port]),
        .write_i(tag_write),
        .waddr_i(ctrl_update_i.set),
        .wdata_i(check_write_data),
        .wmask_i(check_write_mask)
    );
  end

  // held tag of one control-copy way
  // The pin lasts while the way holds the W bit of its thread, so it ends with the release of
  // that thread's W bits after its drain, with an abort and with an invalidation, and it ends
  // with an install. A tag scrub rewrites the same tag without a state write and keeps it.
  tag_pin_t pin_q;
  tag_pin_t pin_d;
  ways_t    pinned;
  logic     pin_match;

  always_comb begin
    pin_d = pin_i.valid ? pin_i : pin_q;
    if (pin_d.valid && !lines_d[pin_d.set][pin_d.way].write[pin_d.thread]) begin
      pin_d = '0;
    end
    if (pin_d.valid && tag_write && ctrl_update_i.state_write &&
        (ctrl_update_i.set == pin_d.set) && (ctrl_update_i.way == pin_d.way)) begin
      pin_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q <= '0;
    end else begin
      pin_q <= pin_d;
    end
  end

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      pinned[way] = pin_q.valid && (pin_q.set == c2_set_q[CtrlPort]) && (pin_q.way == way_t'(way));
    end
  end

  assign pin_match = pin_q.tag == compare_tag[CtrlPort];

  ways_t [Ports-1:0] tag_error;

  // C2 compare
  // A tag written in the C1 cycle is taken from the registered update, because the copy read the
  // old one.
  tag_t       [Ports-1:0][NumWays-1:0] tags;
  tag_check_t [Ports-1:0][NumWays-1:0] checks;
  ways_t      [Ports-1:0]              tag_match;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int way = 0; way < NumWays; way++) begin
        tags[port][way]   = tag_rdata[port][way/WaysPerRow][(way%WaysPerRow)*SlotWidth+:TagWidth];
        checks[port][way] = check_rdata[port][way*TagCheckWidth+:TagCheckWidth];
        if (update_match_q[port] && update_tag_write_q && (update_way_q == way_t'(way))) begin
          tags[port][way]   = update_tag_q;
          checks[port][way] = update_check_q;
        end
        tag_match[port][way] = tags[port][way] == compare_tag[port];
        if ((port == CtrlPort) && pinned[way]) begin
          tag_match[port][way] = pin_match;
        end
        hit_ways[port][way] = c2_valid_q[port] && (row_live[port][way].state != MesiI) &&
            tag_match[port][way];
      end
      results[port] = make_result(hit_ways[port], row_live[port]);
      results[port].tag_error = tag_error[port] != '0;
    end
  end

  assign load_result_o = results[LoadPorts-1:0];
  assign ctrl_result_o = results[CtrlPort];

  // C2 tag check of every way beside the raw compare
  tag_t       [Ports-1:0][NumWays-1:0] corrected_tags;
  tag_check_t [Ports-1:0][NumWays-1:0] syndromes;
  ways_t      [Ports-1:0]              tag_uncorrectable;
  ways_t      [Ports-1:0]              tag_corrected;

  for (genvar port = 0; port < Ports; port++) begin : g_tag_check
    for (genvar way = 0; way < NumWays; way++) begin : g_way
      ewh_secded_dec #(
          .PayloadWidth(TagWidth),
          .CheckWidth  (TagCheckWidth),
          .Columns     (TagCodeColumns)
      ) u_decode (
          .payload_i      (tags[port][way]),
          .check_i        (checks[port][way]),
          .payload_o      (corrected_tags[port][way]),
          .syndrome_o     (syndromes[port][way]),
          .corrected_o    (tag_corrected[port][way]),
          .uncorrectable_o(tag_uncorrectable[port][way])
      );

      if (port == CtrlPort) begin : g_ctrl
        assign tag_error[port][way] = c2_valid_q[port] && !pinned[way] &&
            (row_live[port][way].state != MesiI) && (syndromes[port][way] != '0);
      end else begin : g_load
        assign tag_error[port][way] = c2_valid_q[port] && (row_live[port][way].state != MesiI) &&
            (syndromes[port][way] != '0);
      end
    end
  end

  // the way that the tag scrub reads, from each copy
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      scrub_tag_o[port] = corrected_tags[port][scrub_way_i];
      scrub_lost_o[port] = tag_uncorrectable[port][scrub_way_i];
      scrub_present_o[port] = row_live[port][scrub_way_i].state != MesiI;
    end
  end

  // corrected tags of the control copy, for the retire operation
  assign ctrl_tags_o = corrected_tags[CtrlPort];
  assign ctrl_tags_lost_o = tag_uncorrectable[CtrlPort];

  // one report per copy, the lowest way in error
  ecc_report_t [Ports-1:0] report;
  ecc_report_t [Ports-1:0] report_q;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      report[port] = '0;
      for (int way = NumWays - 1; way >= 0; way--) begin
        if (tag_error[port][way] && !c2_quiet_q[port]) begin
          report[port].valid = 1'b1;
          report[port].uncorrectable = tag_uncorrectable[port][way];
          report[port].way = way_t'(way);
          report[port].syndrome = MaxCheckWidth'(syndromes[port][way]);
        end
      end
      report[port].tag = 1'b1;
      report[port].copy = tag_copy_e'(port);
      report[port].set = c2_set_q[port];
      report[port].line_known = 1'b1;
      report[port].line = {compare_tag[port], c2_set_q[port]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= report;
    end
  end

  assign report_o = report_q;

  // PLRU, touched by load hits and control updates
  logic [Ports-1:0] touch;
  set_t [Ports-1:0] touch_set;
  way_t [Ports-1:0] touch_way;

  for (genvar port = 0; port < LoadPorts; port++) begin : g_load_touch
    assign touch[port] = load_touch_i[port] && results[port].hit && !results[port].tag_error;
    assign touch_set[port] = c2_set_q[port];
    assign touch_way[port] = results[port].way;
  end

  assign touch[CtrlPort] = ctrl_update_i.valid && ctrl_update_i.touch;
  assign touch_set[CtrlPort] = ctrl_update_i.set;
  assign touch_way[CtrlPort] = ctrl_update_i.way;

  // victim among the candidate ways that hold no write-set line
  // A mask whose ways are all retired gives way to every way in service of the set, because
  // the fill would otherwise wait for ever. The table keeps one way of each set in service.
  ways_t    candidate;
  ways_t    allowed;
  ways_t    invalid;
  way_t     victim_way;
  logic     no_victim;
  threads_t candidate_write;

  always_comb begin
    candidate = victim_mask_i & ~retired_i;
    if ((victim_mask_i != '0) && (candidate == '0)) begin
      candidate = ~retired_i;
    end
  end

  always_comb begin
    candidate_write = '0;
    for (int way = 0; way < NumWays; way++) begin
      allowed[way] = candidate[way] && (row_live[CtrlPort][way].write == '0);
      invalid[way] = (row_live[CtrlPort][way].state == MesiI);
      if (candidate[way]) begin
        candidate_write = candidate_write | row_live[CtrlPort][way].write;
      end
    end
  end

  ewh_plru #(
      .Cfg    (Cfg),
      .Touches(Ports)
  ) u_plru (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .touch_i     (touch),
      .touch_set_i (touch_set),
      .touch_way_i (touch_way),
      .lookup_i    (ctrl_lookup_i),
      .lookup_set_i(ctrl_set_i),
      .allowed_i   (allowed),
      .invalid_i   (invalid),
      .victim_way_o(victim_way),
      .no_victim_o (no_victim)
  );

  always_comb begin
    victim_o = '0;
    if (c2_valid_q[CtrlPort] && !no_victim) begin
      victim_o.valid = 1'b1;
      victim_o.way   = victim_way;
      victim_o.state = row_live[CtrlPort][victim_way].state;
      victim_o.read  = row_live[CtrlPort][victim_way].read;
      if (row_live[CtrlPort][victim_way].state != MesiI) begin
        victim_o.tag = tags[CtrlPort][victim_way];
      end
    end
  end

  // threads whose W lines hold the candidate ways
  assign candidate_write_o = c2_valid_q[CtrlPort] ? candidate_write : '0;

  if ((NumWays != Ways) || (NumSets != 2 ** SetWidth) || (NumThreads != Threads)) begin : g_cfg_check
    $error("the tag array geometry does not match the package widths");
  end

  if ((TagWidth > SlotWidth) || (NumWays % WaysPerRow != 0)) begin : g_slot_check
    $error("two tags must fit one tag register-file row");
  end

  if ((TagCheckRowWidth > RowWidth) || (TagCodeWidth > 2 ** CodeBitWidth)) begin : g_code_check
    $error("the check bits of a set must fit one register-file row");
  end

`ifndef SYNTHESIS
  // whole-array summaries for the invariants
  threads_t any_read;
  threads_t any_write;
  logic     shared_write;
  logic     unowned_write;

  always_comb begin
    any_read = '0;
    any_write = '0;
    shared_write = 1'b0;
    unowned_write = 1'b0;
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        any_read  = any_read | lines_q[set][way].read;
        any_write = any_write | lines_q[set][way].write;
        if ((lines_q[set][way].write & (lines_q[set][way].write - 1'b1)) != '0) begin
          shared_write = 1'b1;
        end
        if ((lines_q[set][way].write != '0) && (lines_q[set][way].state != MesiE) &&
            (lines_q[set][way].state != MesiM)) begin
          unowned_write = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared_write);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unowned_write);

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_flash_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i[thread] |=> !any_write[thread]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_i[thread] |=> !any_write[thread]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     commit_i[thread] || abort_i[thread] |=> !any_read[thread]);
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port_check
    // a tag in error can equal another way's tag
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !results[port].tag_error |-> $onehot0(hit_ways[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     c2_valid_q[port] |-> row_live[port] == lines_q[c2_set_q[port]]);
  end

  // a load meeting a control update on its line replays instead of setting R
  for (genvar port = 0; port < LoadPorts; port++) begin : g_read_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_event[port] && ctrl_update_i.valid |->
                     (ctrl_update_i.set != c2_set_q[port]) ||
                     (ctrl_update_i.way != results[port].way));
  end

  // the tag scrub takes a load port's lookup only in a cycle in which that port has none
  assert property (@(posedge clk_i) disable iff (!rst_ni) (load_lookup_i & scrub_steal_i) == '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_o.valid |-> allowed[victim_o.way]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_o.valid |-> !retired_i[victim_o.way]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) retired_i != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c2_valid_q[CtrlPort] && !victim_o.valid && (victim_mask_i != '0) |->
                   candidate_write_o != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   victim_o.valid && (allowed & invalid) != '0 |-> victim_o.state == MesiI);

  // a pin names a valid way, which has a W bit when the pin is made
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pin_i.valid |-> (lines_q[pin_i.set][pin_i.way].state != MesiI) &&
                                   lines_q[pin_i.set][pin_i.way].write[pin_i.thread]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pin_q.valid |-> lines_q[pin_q.set][pin_q.way].state != MesiI &&
                                   lines_q[pin_q.set][pin_q.way].write[pin_q.thread]);

  // the pinned way compares as its corrected tag would
  for (genvar way = 0; way < NumWays; way++) begin : g_pin_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pinned[way] && c2_valid_q[CtrlPort] &&
                     (row_live[CtrlPort][way].state != MesiI) &&
                     !tag_uncorrectable[CtrlPort][way] |->
                     hit_ways[CtrlPort][way] ==
                     (corrected_tags[CtrlPort][way] == compare_tag[CtrlPort]));
  end

  for (genvar port = 0; port < Ports; port++) begin : g_report_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (tag_corrected[port] & tag_uncorrectable[port]) == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     report_o[port].valid |-> report_o[port].copy == tag_copy_e'(port));
  end
`endif

endmodule
