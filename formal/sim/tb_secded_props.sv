module tb_secded_props;
  import ewh_pkg::*;

  // the reduced build's tag width, beside the full-size codes of the package
  localparam int unsigned ReducedTagWidth = TagWidth + 2;
  localparam int unsigned DataIndexWidth = $clog2(DataCodeWidth);
  localparam int unsigned TagIndexWidth = $clog2(TagCodeWidth);
  localparam int unsigned ReducedIndexWidth = $clog2(ReducedTagWidth + TagCheckWidth);

  typedef logic [ReducedTagWidth-1:0][TagCheckWidth-1:0] reduced_columns_t;

  function automatic reduced_columns_t reduced_columns();
    reduced_columns_t columns;
    for (int unsigned index = 0; index < ReducedTagWidth; index++) begin
      columns[index] = TagCheckWidth'(hsiao_column(index, TagCheckWidth));
    end
    return columns;
  endfunction

  int unsigned cycles = 50000;
  int unsigned seed = 1;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  logic [ DataPayloadWidth-1:0] data_payload;
  logic [   DataIndexWidth-1:0] data_first;
  logic [   DataIndexWidth-1:0] data_second;
  logic [         TagWidth-1:0] tag_payload;
  logic [    TagIndexWidth-1:0] tag_first;
  logic [    TagIndexWidth-1:0] tag_second;
  logic [  ReducedTagWidth-1:0] reduced_payload;
  logic [ReducedIndexWidth-1:0] reduced_first;
  logic [ReducedIndexWidth-1:0] reduced_second;

  ewh_secded_props #(
      .PayloadWidth(DataPayloadWidth),
      .CheckWidth  (DataCheckWidth),
      .Columns     (DataCodeColumns)
  ) u_data (
      .clk_i    (clk),
      .payload_i(data_payload),
      .first_i  (data_first),
      .second_i (data_second)
  );

  ewh_secded_props #(
      .PayloadWidth(TagWidth),
      .CheckWidth  (TagCheckWidth),
      .Columns     (TagCodeColumns)
  ) u_tag (
      .clk_i    (clk),
      .payload_i(tag_payload),
      .first_i  (tag_first),
      .second_i (tag_second)
  );

  ewh_secded_props #(
      .PayloadWidth(ReducedTagWidth),
      .CheckWidth  (TagCheckWidth),
      .Columns     (reduced_columns())
  ) u_reduced (
      .clk_i    (clk),
      .payload_i(reduced_payload),
      .first_i  (reduced_first),
      .second_i (reduced_second)
  );

  // two distinct bit indices below the code width
  task automatic pick_pair(input int unsigned width, output int unsigned first,
                           output int unsigned second);
    first  = $urandom % width;
    second = (first + 1 + $urandom % (width - 1)) % width;
  endtask

  task automatic drive();
    int unsigned first;
    int unsigned second;
    data_payload = {$urandom, $urandom, $urandom};
    tag_payload = TagWidth'($urandom);
    reduced_payload = ReducedTagWidth'($urandom);
    pick_pair(DataCodeWidth, first, second);
    data_first  = DataIndexWidth'(first);
    data_second = DataIndexWidth'(second);
    pick_pair(TagCodeWidth, first, second);
    tag_first  = TagIndexWidth'(first);
    tag_second = TagIndexWidth'(second);
    pick_pair(ReducedTagWidth + TagCheckWidth, first, second);
    reduced_first  = ReducedIndexWidth'(first);
    reduced_second = ReducedIndexWidth'(second);
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    drive();
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("secded: %0d cycles", cycles);
    $finish;
  end

endmodule
