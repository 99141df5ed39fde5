module ewh_h3_hash
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the widths come from InWidth and OutWidth
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned InWidth = LineAddrWidth,
    parameter int unsigned OutWidth = 10,
    parameter logic [63:0] Seed = 64'd1
) (
    input  logic [ InWidth-1:0] data_i,
    output logic [OutWidth-1:0] hash_o
);

  typedef logic [OutWidth-1:0] row_t;
  typedef row_t [InWidth-1:0] matrix_t;

  localparam logic [63:0] Gamma = 64'h9E37_79B9_7F4A_7C15;

  // one splitmix64 output per matrix row, drawn again when all zero so that every input bit
  // reaches the hash
  function automatic matrix_t make_matrix(logic [63:0] seed);
    matrix_t        matrix;
    logic    [63:0] state;
    logic    [63:0] mixed;
    state = seed;
    for (int row = 0; row < InWidth; row++) begin
      mixed = '0;
      while (row_t'(mixed) == '0) begin
        state = state + Gamma;
        mixed = state;
        mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
        mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
        mixed = mixed ^ (mixed >> 31);
      end
      matrix[row] = row_t'(mixed);
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = make_matrix(Seed);

  always_comb begin
    hash_o = '0;
    for (int index = 0; index < InWidth; index++) begin
      if (data_i[index]) begin
        hash_o = hash_o ^ Matrix[index];
      end
    end
  end

  if ((OutWidth < 1) || (OutWidth > 64)) begin : g_width_check
    $error("the hash output is 1 to 64 bits wide");
  end

endmodule
