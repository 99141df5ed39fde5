module ewh_secded_props #(
    parameter int unsigned PayloadWidth = 65,
    parameter int unsigned CheckWidth = 8,
    parameter logic [PayloadWidth-1:0][CheckWidth-1:0] Columns = '0,
    localparam int unsigned CodeWidth = PayloadWidth + CheckWidth,
    localparam int unsigned IndexWidth = $clog2(CodeWidth)
) (
    input logic                    clk_i,
    input logic [PayloadWidth-1:0] payload_i,
    input logic [  IndexWidth-1:0] first_i,
    input logic [  IndexWidth-1:0] second_i
);

  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [PayloadWidth-1:0] payload_t;
  typedef logic [CheckWidth-1:0] check_t;

  check_t check;
  code_t  clean_code;
  code_t  single_code;
  code_t  double_code;

  ewh_secded_enc #(
      .PayloadWidth(PayloadWidth),
      .CheckWidth  (CheckWidth),
      .Columns     (Columns)
  ) u_encode (
      .payload_i(payload_i),
      .check_o  (check)
  );

  // codeword bit order: payload from bit 0, then the check bits
  assign clean_code  = {check, payload_i};
  assign single_code = clean_code ^ (code_t'(1) << first_i);
  assign double_code = single_code ^ (code_t'(1) << second_i);

  payload_t clean_payload;
  payload_t single_payload;
  payload_t double_payload;
  check_t   clean_syndrome;
  check_t   single_syndrome;
  check_t   double_syndrome;
  logic     clean_corrected;
  logic     single_corrected;
  logic     double_corrected;
  logic     clean_uncorrectable;
  logic     single_uncorrectable;
  logic     double_uncorrectable;

  ewh_secded_dec #(
      .PayloadWidth(PayloadWidth),
      .CheckWidth  (CheckWidth),
      .Columns     (Columns)
  ) u_clean (
      .payload_i      (clean_code[PayloadWidth-1:0]),
      .check_i        (clean_code[PayloadWidth+:CheckWidth]),
      .payload_o      (clean_payload),
      .syndrome_o     (clean_syndrome),
      .corrected_o    (clean_corrected),
      .uncorrectable_o(clean_uncorrectable)
  );

  ewh_secded_dec #(
      .PayloadWidth(PayloadWidth),
      .CheckWidth  (CheckWidth),
      .Columns     (Columns)
  ) u_single (
      .payload_i      (single_code[PayloadWidth-1:0]),
      .check_i        (single_code[PayloadWidth+:CheckWidth]),
      .payload_o      (single_payload),
      .syndrome_o     (single_syndrome),
      .corrected_o    (single_corrected),
      .uncorrectable_o(single_uncorrectable)
  );

  ewh_secded_dec #(
      .PayloadWidth(PayloadWidth),
      .CheckWidth  (CheckWidth),
      .Columns     (Columns)
  ) u_double (
      .payload_i      (double_code[PayloadWidth-1:0]),
      .check_i        (double_code[PayloadWidth+:CheckWidth]),
      .payload_o      (double_payload),
      .syndrome_o     (double_syndrome),
      .corrected_o    (double_corrected),
      .uncorrectable_o(double_uncorrectable)
  );

  // two distinct bits of the codeword
  assume property (@(posedge clk_i) (32'(first_i) < CodeWidth) && (32'(second_i) < CodeWidth) &&
                   (first_i != second_i));

  // the encoder's codeword decodes clean
  assert property (@(posedge clk_i) (clean_syndrome == '0) && (clean_payload == payload_i) &&
                   !clean_corrected && !clean_uncorrectable);

  // every single flip is corrected, the payload restored
  assert property (@(posedge clk_i) (single_syndrome != '0) && (single_payload == payload_i) &&
                   single_corrected && !single_uncorrectable);

  // every double flip is detected and not miscorrected
  assert property (@(posedge clk_i) (double_syndrome != '0) && double_uncorrectable &&
                   !double_corrected);

  // verilator lint_off UNUSEDSIGNAL
  // a detected double flip leaves the payload as it was read
  payload_t unused_payload;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_payload = double_payload;

endmodule
