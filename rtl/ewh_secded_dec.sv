module ewh_secded_dec #(
    parameter int unsigned PayloadWidth = 65,
    parameter int unsigned CheckWidth = 8,
    parameter logic [PayloadWidth-1:0][CheckWidth-1:0] Columns = '0
) (
    input  logic [PayloadWidth-1:0] payload_i,
    input  logic [  CheckWidth-1:0] check_i,
    output logic [PayloadWidth-1:0] payload_o,
    output logic [  CheckWidth-1:0] syndrome_o,
    output logic                    corrected_o,
    output logic                    uncorrectable_o
);

  logic [  CheckWidth-1:0] expected;
  logic [PayloadWidth-1:0] flip;
  logic                    check_bit_error;

  ewh_secded_enc #(
      .PayloadWidth(PayloadWidth),
      .CheckWidth  (CheckWidth),
      .Columns     (Columns)
  ) u_encode (
      .payload_i(payload_i),
      .check_o  (expected)
  );

  assign syndrome_o = check_i ^ expected;

  // a single flip shows as its payload column, or as one bit for a check bit
  always_comb begin
    for (int unsigned index = 0; index < PayloadWidth; index++) begin
      flip[index] = syndrome_o == Columns[index];
    end
  end

  // written out, because the synthesis front end has no $onehot
  assign check_bit_error = (syndrome_o != '0) && ((syndrome_o & (syndrome_o - 1'b1)) == '0);
  assign payload_o = payload_i ^ flip;
  assign corrected_o = (|flip) || check_bit_error;
  assign uncorrectable_o = (syndrome_o != '0) && !corrected_o;

endmodule
