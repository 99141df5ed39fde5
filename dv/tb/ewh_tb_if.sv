interface ewh_core_if (
    input logic clk,
    input logic rst_n
);
  import ewh_pkg::*;

  logic       [1:0] load_req_valid;
  logic       [1:0] load_req_ready;
  load_req_t  [1:0] load_req;
  logic       [1:0] load_rsp_valid;
  load_rsp_t  [1:0] load_rsp;

  logic             store_req_valid;
  logic       [1:0] store_req_ready;
  store_req_t       store_req;
  logic       [1:0] store_buffer_empty;

  logic             tx_cmd_valid;
  logic       [1:0] tx_cmd_ready;
  tx_cmd_t          tx_cmd;
  logic       [1:0] tx_rsp_valid;
  tx_rsp_t    [1:0] tx_rsp;
  logic       [1:0] interrupt;
endinterface

interface ewh_fabric_if (
    input logic clk,
    input logic rst_n
);
  import ewh_pkg::*;

  logic         req_valid;
  logic         req_ready;
  fab_req_t     req;

  logic         snp_valid;
  logic         snp_ready;
  fab_snp_t     snp;

  logic         rsp_out_valid;
  logic         rsp_out_ready;
  fab_rsp_out_t rsp_out;

  logic         rsp_in_valid;
  logic         rsp_in_ready;
  fab_rsp_in_t  rsp_in;

  logic         dat_out_valid;
  logic         dat_out_ready;
  fab_dat_out_t dat_out;

  logic         dat_in_valid;
  logic         dat_in_ready;
  fab_dat_in_t  dat_in;
endinterface

interface ewh_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        err_irq;
endinterface

interface ewh_sys_if (
    input logic clk
);
  import ewh_pkg::*;

  logic       rst_n;
  timestamp_t time_base;
  logic       time_load;
  timestamp_t time_value;
endinterface

// refusal tracker ports of one core, driven by hierarchical reference
interface ewh_tracker_if;
  import ewh_pkg::*;

  refuse_query_t [TrackerPorts-1:0] query;
  logic          [TrackerPorts-1:0] allowed;
  logic          [TrackerPorts-1:0] take;
  logic          [     Threads-1:0] snoop_refused_by;
  refuse_query_t [TrackerPorts-1:0] freed;
endinterface

// state update of the retire operation of one core, driven by hierarchical reference
interface ewh_retire_if;
  import ewh_pkg::*;

  state_update_t update;
endinterface
