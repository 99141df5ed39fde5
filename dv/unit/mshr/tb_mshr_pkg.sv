package tb_mshr_pkg;
  import ewh_pkg::*;

  typedef struct {
    string name;
    int cycles;
    int request_percent[3];
    int port_thread[3];
    int device_percent;
    int begin_percent;
    int end_percent;
    int abort_percent;
    int lines;
    int sets;
    int fill_delay_min;
    int fill_delay_max;
    int exclusive_percent;
    int cancel_percent;
    int req_ready_percent;
    int ack_ready_percent;
    int rsp_ready_percent;
    int grant_percent;
    int wb_ready_percent;
    int wb_ack_delay;
    int push_percent;
    int snoop_percent;
    logic [Threads-1:0] threads;
    int dirty_lines;
    int poison_percent;
    int flip_percent;
    int double_percent;
    int reset_at;
    mode_cfg_t mode;
  } knobs_t;

  class entry_c;
    line_addr_t line;
    int allocated;
    int op;
    int thread;
    bit tx;
    int epoch;
    bit dead;
    longint unsigned timestamp;
    int accepted;
    bit sent;
    int txn;
    bit filled;
    logic [LineWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
    mesi_e grant;
    bit installed;
    bit dropped;
    bit acked;
    bit cancelled;
    int retired_cycle;
    bit retired;
  endclass

  class target_c;
    entry_c entry;
    int accepted;
    int thread;
    int id;
    bit own;
    int offset;
    access_size_e size;
    bit tx;
    bit dead;
    bit done;
  endclass

  class wb_c;
    line_addr_t line;
    logic [LineWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
    bit clean;
    bit sent;
    int txn;
    bit acked;
  endclass

  // expected load data from a line
  function automatic logic [LoadDataWidth-1:0] load_data(logic [LineWidth-1:0] line, int offset,
                                                         access_size_e size);
    logic [LoadDataWidth-1:0] value;
    int bytes;
    bytes = 1 << int'(size);
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      value[index*8+:8] = line[(offset+index)*8+:8];
    end
    return value;
  endfunction

  // Hsiao data code built here on its own: odd weights from 3 up, each weight in increasing value
  function automatic int unsigned bit_count(int unsigned value);
    /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    for (int position = 0; position < 32; position++) count += (value >> position) & 1;
    return count;
  endfunction

  int unsigned payload_columns[$];

  // syndrome of codeword bit index: a payload column, or one check bit
  function automatic int unsigned code_column(int index);
    if (payload_columns.size() == 0) begin
      for (int weight = 3; weight <= DataCheckWidth; weight += 2) begin
        for (int unsigned value = 0; value < (1 << DataCheckWidth); value++) begin
          if (bit_count(value) == weight) payload_columns.push_back(value);
        end
      end
    end
    if (index >= DataPayloadWidth) return 1 << (index - DataPayloadWidth);
    return payload_columns[index];
  endfunction

  function automatic logic [DataCheckWidth-1:0] data_check(logic poison, logic [WordWidth-1:0] word);
    logic [DataPayloadWidth-1:0] payload;
    int unsigned check;
    payload = {poison, word};
    check = 0;
    for (int index = 0; index < DataPayloadWidth; index++) begin
      if (payload[index]) check ^= code_column(index);
    end
    return DataCheckWidth'(check);
  endfunction

  function automatic int op_of(miss_kind_e kind);
    case (kind)
      MissOwn: return 1;
      MissDevice: return 2;
      default: return 0;
    endcase
  endfunction

endpackage
