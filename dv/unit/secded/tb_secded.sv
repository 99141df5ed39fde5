module tb_secded;
  import ewh_pkg::*;

  localparam int unsigned Payloads = 200;

  // data code: 64-bit word and its poison bit
  logic [DataPayloadWidth-1:0] data_payload;
  logic [  DataCheckWidth-1:0] data_check;
  logic [DataPayloadWidth-1:0] data_read_payload;
  logic [  DataCheckWidth-1:0] data_read_check;
  logic [DataPayloadWidth-1:0] data_corrected_payload;
  logic [  DataCheckWidth-1:0] data_syndrome;
  logic                        data_corrected;
  logic                        data_uncorrectable;

  ewh_secded_enc #(
      .PayloadWidth(DataPayloadWidth),
      .CheckWidth  (DataCheckWidth),
      .Columns     (DataCodeColumns)
  ) u_data_enc (
      .payload_i(data_payload),
      .check_o  (data_check)
  );

  ewh_secded_dec #(
      .PayloadWidth(DataPayloadWidth),
      .CheckWidth  (DataCheckWidth),
      .Columns     (DataCodeColumns)
  ) u_data_dec (
      .payload_i      (data_read_payload),
      .check_i        (data_read_check),
      .payload_o      (data_corrected_payload),
      .syndrome_o     (data_syndrome),
      .corrected_o    (data_corrected),
      .uncorrectable_o(data_uncorrectable)
  );

  // tag code at this build's tag width
  logic [     TagWidth-1:0] tag_payload;
  logic [TagCheckWidth-1:0] tag_check;
  logic [     TagWidth-1:0] tag_read_payload;
  logic [TagCheckWidth-1:0] tag_read_check;
  logic [     TagWidth-1:0] tag_corrected_payload;
  logic [TagCheckWidth-1:0] tag_syndrome;
  logic                     tag_corrected;
  logic                     tag_uncorrectable;

  ewh_secded_enc #(
      .PayloadWidth(TagWidth),
      .CheckWidth  (TagCheckWidth),
      .Columns     (TagCodeColumns)
  ) u_tag_enc (
      .payload_i(tag_payload),
      .check_o  (tag_check)
  );

  ewh_secded_dec #(
      .PayloadWidth(TagWidth),
      .CheckWidth  (TagCheckWidth),
      .Columns     (TagCodeColumns)
  ) u_tag_dec (
      .payload_i      (tag_read_payload),
      .check_i        (tag_read_check),
      .payload_o      (tag_corrected_payload),
      .syndrome_o     (tag_syndrome),
      .corrected_o    (tag_corrected),
      .uncorrectable_o(tag_uncorrectable)
  );

  // Reference code, built here from the Hsiao rule rather than taken from the package: payload
  // column j is the j-th check pattern of odd weight 3 or more, by weight and then by value.
  int unsigned data_columns[];
  int unsigned tag_columns [];

  function automatic int unsigned ones(int unsigned value);
    int unsigned count;
    count = 0;
    for (int unsigned position = 0; position < 32; position++) begin
      count += (value >> position) & 1;
    end
    return count;
  endfunction

  task automatic build_columns(input int unsigned check_width, input int unsigned payload_width,
                               output int unsigned columns[]);
    int unsigned next;
    columns = new[payload_width];
    next = 0;
    for (int unsigned weight = 3; weight <= check_width; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_width); value++) begin
        if ((ones(value) == weight) && (next < payload_width)) begin
          columns[next] = value;
          next++;
        end
      end
    end
    if (next < payload_width) $fatal(1, "no Hsiao code of %0d check bits", check_width);
  endtask

  // syndrome contribution of codeword bit index: a payload column or a single check bit
  function automatic int unsigned code_column(int unsigned columns[], int unsigned payload_width,
                                              int unsigned index);
    if (index < payload_width) return columns[index];
    return 1 << (index - payload_width);
  endfunction

  int unsigned passed;
  int unsigned failed;
  int unsigned errors;
  longint unsigned cases;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("%s", what);
  endtask

  // payload p: the encoder, a clean read, every single flip and every double flip
  task automatic check_data(logic [DataPayloadWidth-1:0] payload);
    logic [DataCodeWidth-1:0] code;
    logic [DataCodeWidth-1:0] flipped;
    int unsigned expected_check;
    int unsigned expected_syndrome;

    expected_check = 0;
    for (int unsigned index = 0; index < DataPayloadWidth; index++) begin
      if (payload[index]) expected_check ^= data_columns[index];
    end
    data_payload = payload;
    #1;
    if (int'(data_check) != int'(expected_check)) begin
      fail($sformatf("data %h: check %h, expected %h", payload, data_check, expected_check));
    end
    code = {DataCheckWidth'(expected_check), payload};

    for (int first = -1; first < int'(DataCodeWidth); first++) begin
      for (int second = first; second < int'(DataCodeWidth); second++) begin
        if ((second == first) && (first >= 0)) continue;
        flipped = code;
        expected_syndrome = 0;
        if (first >= 0) begin
          flipped[first] = !flipped[first];
          expected_syndrome ^= code_column(data_columns, DataPayloadWidth, first);
        end
        if (second != first) begin
          flipped[second] = !flipped[second];
          expected_syndrome ^= code_column(data_columns, DataPayloadWidth, second);
        end
        {data_read_check, data_read_payload} = flipped;
        #1;
        cases++;
        if (int'(data_syndrome) != int'(expected_syndrome)) begin
          fail($sformatf(
               "data %h bits %0d %0d: syndrome %h, expected %h",
               payload,
               first,
               second,
               data_syndrome,
               expected_syndrome
               ));
        end
        if ((first < 0) && (second < 0)) begin
          if (data_corrected || data_uncorrectable || (data_corrected_payload != payload)) begin
            fail($sformatf(
                 "data %h clean: corrected %b uncorrectable %b payload %h",
                 payload,
                 data_corrected,
                 data_uncorrectable,
                 data_corrected_payload
                 ));
          end
        end else if (first < 0) begin
          if (!data_corrected || data_uncorrectable || (data_corrected_payload != payload)) begin
            fail($sformatf(
                 "data %h bit %0d: corrected %b uncorrectable %b payload %h",
                 payload,
                 second,
                 data_corrected,
                 data_uncorrectable,
                 data_corrected_payload
                 ));
          end
        end else if (data_corrected || !data_uncorrectable) begin
          fail($sformatf(
               "data %h bits %0d %0d: corrected %b uncorrectable %b",
               payload,
               first,
               second,
               data_corrected,
               data_uncorrectable
               ));
        end
      end
    end
  endtask

  task automatic check_tag(logic [TagWidth-1:0] payload);
    logic [TagCodeWidth-1:0] code;
    logic [TagCodeWidth-1:0] flipped;
    int unsigned expected_check;
    int unsigned expected_syndrome;

    expected_check = 0;
    for (int unsigned index = 0; index < TagWidth; index++) begin
      if (payload[index]) expected_check ^= tag_columns[index];
    end
    tag_payload = payload;
    #1;
    if (int'(tag_check) != int'(expected_check)) begin
      fail($sformatf("tag %h: check %h, expected %h", payload, tag_check, expected_check));
    end
    code = {TagCheckWidth'(expected_check), payload};

    for (int first = -1; first < int'(TagCodeWidth); first++) begin
      for (int second = first; second < int'(TagCodeWidth); second++) begin
        if ((second == first) && (first >= 0)) continue;
        flipped = code;
        expected_syndrome = 0;
        if (first >= 0) begin
          flipped[first] = !flipped[first];
          expected_syndrome ^= code_column(tag_columns, TagWidth, first);
        end
        if (second != first) begin
          flipped[second] = !flipped[second];
          expected_syndrome ^= code_column(tag_columns, TagWidth, second);
        end
        {tag_read_check, tag_read_payload} = flipped;
        #1;
        cases++;
        if (int'(tag_syndrome) != int'(expected_syndrome)) begin
          fail($sformatf(
               "tag %h bits %0d %0d: syndrome %h, expected %h",
               payload,
               first,
               second,
               tag_syndrome,
               expected_syndrome
               ));
        end
        if ((first < 0) && (second < 0)) begin
          if (tag_corrected || tag_uncorrectable || (tag_corrected_payload != payload)) begin
            fail($sformatf(
                 "tag %h clean: corrected %b uncorrectable %b payload %h",
                 payload,
                 tag_corrected,
                 tag_uncorrectable,
                 tag_corrected_payload
                 ));
          end
        end else if (first < 0) begin
          if (!tag_corrected || tag_uncorrectable || (tag_corrected_payload != payload)) begin
            fail($sformatf(
                 "tag %h bit %0d: corrected %b uncorrectable %b payload %h",
                 payload,
                 second,
                 tag_corrected,
                 tag_uncorrectable,
                 tag_corrected_payload
                 ));
          end
        end else if (tag_corrected || !tag_uncorrectable) begin
          fail($sformatf(
               "tag %h bits %0d %0d: corrected %b uncorrectable %b",
               payload,
               first,
               second,
               tag_corrected,
               tag_uncorrectable
               ));
        end
      end
    end
  endtask

  task automatic finish_test(string name, int unsigned start_errors, longint unsigned start_cases);
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s (%0d codewords)", name, cases - start_cases);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - start_errors);
    end
  endtask

  initial begin
    int unsigned start_errors;
    longint unsigned start_cases;
    logic [DataPayloadWidth-1:0] data_value;
    logic [TagWidth-1:0] tag_value;

    build_columns(DataCheckWidth, DataPayloadWidth, data_columns);
    build_columns(TagCheckWidth, TagWidth, tag_columns);
    data_payload = '0;
    data_read_payload = '0;
    data_read_check = '0;
    tag_payload = '0;
    tag_read_payload = '0;
    tag_read_check = '0;

    // zero, all ones, poison alone, then random words with random poison
    start_errors = errors;
    start_cases = cases;
    check_data('0);
    check_data('1);
    check_data(DataPayloadWidth'(1) << WordWidth);
    for (int count = 0; count < Payloads; count++) begin
      data_value = {1'($urandom), $urandom, $urandom};
      check_data(data_value);
    end
    finish_test($sformatf("data_code_%0d_%0d", DataPayloadWidth, DataCheckWidth), start_errors,
                start_cases);

    start_errors = errors;
    start_cases  = cases;
    check_tag('0);
    check_tag('1);
    for (int count = 0; count < Payloads; count++) begin
      tag_value = TagWidth'($urandom);
      check_tag(tag_value);
    end
    finish_test($sformatf("tag_code_%0d_%0d", TagWidth, TagCheckWidth), start_errors, start_cases);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
