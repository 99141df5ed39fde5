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

  function automatic int op_of(miss_kind_e kind);
    case (kind)
      MissOwn: return 1;
      MissDevice: return 2;
      default: return 0;
    endcase
  endfunction

endpackage
