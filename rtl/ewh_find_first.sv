module ewh_find_first
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the width comes from Width
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned Width = 2,
    parameter bit OneHot = 1'b0,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] bits_i,
    output logic [     Width-1:0] first_o,
    output logic [IndexWidth-1:0] index_o
);

  // an input that is one-hot or zero by design skips the carry chain
  if (OneHot) begin : g_one_hot
    assign first_o = bits_i;
  end else begin : g_lowest
    assign first_o = bits_i & (~bits_i + Width'(1));
  end

  always_comb begin
    index_o = '0;
    for (int position = 0; position < Width; position++) begin
      if (first_o[position]) begin
        index_o = index_o | IndexWidth'(position);
      end
    end
  end

`ifndef SYNTHESIS
  // deferred, so that inputs still settling within a time step are not checked
  always_comb begin
    assert final ($onehot0(first_o));
    assert final ((first_o & ~bits_i) == '0);
    assert final ((first_o == '0) == (bits_i == '0));
  end
`endif

endmodule
