// the victim is left free, which covers every replacement history
module ewh_plru
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter int unsigned Touches = 3,
    localparam int unsigned NumSets = Sets,
    localparam int unsigned NumWays = Ways
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Touches-1:0] touch_i,
    input set_t [Touches-1:0] touch_set_i,
    input way_t [Touches-1:0] touch_way_i,

    input  logic               lookup_i,
    input  set_t               lookup_set_i,
    input  logic [NumWays-1:0] allowed_i,
    input  logic [NumWays-1:0] invalid_i,
    output way_t               victim_way_o,
    output logic               no_victim_o
);

  (* anyseq *)way_t free_way;
  (* anyseq *)logic free_none;

  assign victim_way_o = free_way;
  assign no_victim_o  = free_none;

endmodule
