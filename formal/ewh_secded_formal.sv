module ewh_secded_formal
  import ewh_pkg::*;
#(
    parameter bit Tag = 1'b0,
    localparam int unsigned PayloadWidth = Tag ? TagWidth : DataPayloadWidth,
    localparam int unsigned IndexWidth = $clog2(Tag ? TagCodeWidth : DataCodeWidth)
) (
    input logic                    clk_i,
    input logic [PayloadWidth-1:0] payload_i,
    input logic [  IndexWidth-1:0] first_i,
    input logic [  IndexWidth-1:0] second_i
);

  if (Tag) begin : g_tag
    ewh_secded_props #(
        .PayloadWidth(TagWidth),
        .CheckWidth  (TagCheckWidth),
        .Columns     (TagCodeColumns)
    ) u_props (
        .clk_i    (clk_i),
        .payload_i(payload_i),
        .first_i  (first_i),
        .second_i (second_i)
    );
  end else begin : g_data
    ewh_secded_props #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_props (
        .clk_i    (clk_i),
        .payload_i(payload_i),
        .first_i  (first_i),
        .second_i (second_i)
    );
  end

endmodule
