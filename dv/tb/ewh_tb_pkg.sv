package ewh_tb_pkg;
  import ewh_pkg::*;

  localparam int Cores = 4;
  localparam int Agents = 2 * Cores;
  localparam int LoadPorts = 2;
  localparam int HitLatency = 4;
  localparam int CommandLatency = 4;
  localparam longint Never = 64'sh3fff_ffff_ffff_ffff;

  // the error interrupt of each core, copied by ewh_tb_top where the design has one
`ifdef EWH_ERR_IRQ
  localparam bit ErrIrqProbed = 1;
`else
  localparam bit ErrIrqProbed = 0;
`endif
  bit err_irq[Cores];

  typedef class ewh_env;
  typedef class ewh_tx_record;
  typedef class ewh_core_driver;

  typedef enum int {
    OpLoad,
    OpStore,
    OpBegin,
    OpCommit,
    OpAbort,
    OpAck,
    OpFence,
    OpDelay,
    OpInterrupt,
    OpDeviceLoad,
    OpDeviceStore,
    OpSignal,
    OpWait
  } op_kind_e;

  typedef enum int {
    ThreadIdle,
    ThreadActive,
    ThreadAborted
  } thread_state_e;

  function automatic logic [7:0] initial_byte(paddr_t addr);
    logic [63:0] mixed;
    mixed = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    mixed = mixed ^ (mixed >> 29);
    return mixed[7:0] ^ mixed[39:32];
  endfunction

  function automatic paddr_t chunk_of(paddr_t addr);
    return {addr[PaddrWidth-1:4], 4'b0};
  endfunction

  function automatic paddr_t line_base(line_addr_t line);
    return {line, 6'b0};
  endfunction

  function automatic int size_bytes(access_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic logic [127:0] byte_mask(logic [15:0] mask);
    logic [127:0] bits;
    for (int i = 0; i < 16; i++) bits[8*i+:8] = {8{mask[i]}};
    return bits;
  endfunction


  `include "ewh_tb_cfg.svh"
  `include "ewh_model.svh"
  `include "ewh_program.svh"
  `include "ewh_core_driver.svh"
  `include "ewh_home_node.svh"
  `include "ewh_apb_driver.svh"
  `include "ewh_ecc.svh"
  `include "ewh_tag_flips.svh"
  `include "ewh_env.svh"
  `include "ewh_test_base.svh"

endpackage
