module ewh_secded_enc #(
    parameter int unsigned PayloadWidth = 65,
    parameter int unsigned CheckWidth = 8,
    parameter logic [PayloadWidth-1:0][CheckWidth-1:0] Columns = '0
) (
    input  logic [PayloadWidth-1:0] payload_i,
    output logic [  CheckWidth-1:0] check_o
);

  always_comb begin
    check_o = '0;
    for (int unsigned index = 0; index < PayloadWidth; index++) begin
      check_o ^= Columns[index] & {CheckWidth{payload_i[index]}};
    end
  end

endmodule
