  // Codeword bits are numbered as for ERR_INJECT, with the payload first and the check bits
  // after it. A data word's payload is its 64 data bits and then its poison bit.

  localparam int BackdoorRead = 0;
  localparam int BackdoorFlip = 1;
  localparam int BackdoorStick = 2;
  localparam int BackdoorRelease = 3;

  localparam int BackdoorMetaWidth = $bits(word_meta_t);
  localparam int BackdoorSlotWidth = 32;

`define EWH_BACKDOOR_CALL(PATH) \
    begin \
      case (op) \
        BackdoorFlip: PATH.backdoor_flip(row, bit_index); \
        BackdoorStick: PATH.backdoor_stick(row, bit_index, value); \
        BackdoorRelease: PATH.backdoor_release(row, bit_index); \
        default: ; \
      endcase \
      return PATH.backdoor_read(row, bit_index); \
    end

`define EWH_BACKDOOR_MACRO(CORE, MACRO) \
    ((CORE) * Macros + (MACRO)) * 2: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_data_array.g_macro[MACRO].u_sram.g_model) \
    ((CORE) * Macros + (MACRO)) * 2 + 1: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_data_array.g_macro[MACRO].u_check.g_model)

`define EWH_BACKDOOR_CORE_MACROS(CORE) \
    `EWH_BACKDOOR_MACRO(CORE, 0) `EWH_BACKDOOR_MACRO(CORE, 1) \
    `EWH_BACKDOOR_MACRO(CORE, 2) `EWH_BACKDOOR_MACRO(CORE, 3) \
    `EWH_BACKDOOR_MACRO(CORE, 4) `EWH_BACKDOOR_MACRO(CORE, 5) \
    `EWH_BACKDOOR_MACRO(CORE, 6) `EWH_BACKDOOR_MACRO(CORE, 7) \
    `EWH_BACKDOOR_MACRO(CORE, 8) `EWH_BACKDOOR_MACRO(CORE, 9) \
    `EWH_BACKDOOR_MACRO(CORE, 10) `EWH_BACKDOOR_MACRO(CORE, 11) \
    `EWH_BACKDOOR_MACRO(CORE, 12) `EWH_BACKDOOR_MACRO(CORE, 13) \
    `EWH_BACKDOOR_MACRO(CORE, 14) `EWH_BACKDOOR_MACRO(CORE, 15)

  // one file of a tag copy: files 0 to 3 hold the tags of two ways each, file 4 the check bits
`define EWH_BACKDOOR_TAG_FILES(CORE, COPY) \
    ((CORE) * 3 + (COPY)) * 5: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_tag_array.g_copy[COPY].g_file[0].u_tags.g_model) \
    ((CORE) * 3 + (COPY)) * 5 + 1: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_tag_array.g_copy[COPY].g_file[1].u_tags.g_model) \
    ((CORE) * 3 + (COPY)) * 5 + 2: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_tag_array.g_copy[COPY].g_file[2].u_tags.g_model) \
    ((CORE) * 3 + (COPY)) * 5 + 3: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_tag_array.g_copy[COPY].g_file[3].u_tags.g_model) \
    ((CORE) * 3 + (COPY)) * 5 + 4: \
      `EWH_BACKDOOR_CALL(gen_core[CORE].dut.u_tag_array.g_check_copy[COPY].u_checks.g_model)

`define EWH_BACKDOOR_CORE_TAGS(CORE) \
    `EWH_BACKDOOR_TAG_FILES(CORE, 0) `EWH_BACKDOOR_TAG_FILES(CORE, 1) \
    `EWH_BACKDOOR_TAG_FILES(CORE, 2)

  if (Cores != 4) begin : g_backdoor_check
    $error("the array backdoor lists four cores");
  end

  function automatic logic backdoor_macro_bit(int core, int macro, bit check, int row,
                                              int bit_index, int op, logic value);
    case ((core * Macros + macro) * 2 + int'(check))
      `EWH_BACKDOOR_CORE_MACROS(0)
      `EWH_BACKDOOR_CORE_MACROS(1)
      `EWH_BACKDOOR_CORE_MACROS(2)
      `EWH_BACKDOOR_CORE_MACROS(3)
      default: $fatal(1, "backdoor: no data macro %0d of core %0d", macro, core);
    endcase
    return 1'bx;
  endfunction

  function automatic logic backdoor_tag_file_bit(int core, int copy, int file, int row,
                                                 int bit_index, int op, logic value);
    case ((core * 3 + copy) * 5 + file)
      `EWH_BACKDOOR_CORE_TAGS(0)
      `EWH_BACKDOOR_CORE_TAGS(1)
      `EWH_BACKDOOR_CORE_TAGS(2)
      `EWH_BACKDOOR_CORE_TAGS(3)
      default: $fatal(1, "backdoor: no tag file %0d of copy %0d of core %0d", file, copy, core);
    endcase
    return 1'bx;
  endfunction

`undef EWH_BACKDOOR_CORE_TAGS
`undef EWH_BACKDOOR_TAG_FILES
`undef EWH_BACKDOOR_CORE_MACROS
`undef EWH_BACKDOOR_MACRO
`undef EWH_BACKDOOR_CALL

  // data word w of a line sits in bank w / 2, macro {bank, set[1:0]}, row {set[SetWidth-1:2], way}
  function automatic logic backdoor_data_bit(int core, int set, int way, int word, int code_bit,
                                             int op, logic value);
    int bank;
    int half;
    int macro;
    int row;
    bit check;
    int bit_index;
    if ((word < 0) || (word >= WordsPerLine) || (code_bit < 0) || (code_bit >= DataCodeWidth)) begin
      $fatal(1, "backdoor: no bit %0d of data word %0d", code_bit, word);
    end
    bank = word / WordsPerChunk;
    half = word % WordsPerChunk;
    macro = bank * MacrosPerBank + set % MacrosPerBank;
    row = (set / MacrosPerBank) * Ways + way;

    // One call only, because Verilator copies the case statement into every call site.
    if (code_bit < WordWidth) begin
      check = 1'b0;
      bit_index = half * WordWidth + code_bit;
    end else if (code_bit == WordWidth) begin
      check = 1'b1;
      bit_index = half * BackdoorMetaWidth + DataCheckWidth;
    end else begin
      check = 1'b1;
      bit_index = half * BackdoorMetaWidth + code_bit - DataPayloadWidth;
    end
    return backdoor_macro_bit(core, macro, check, row, bit_index, op, value);
  endfunction

  function automatic logic backdoor_tag_bit(int core, int copy, int set, int way, int code_bit,
                                            int op, logic value);
    int file;
    int bit_index;
    if ((code_bit < 0) || (code_bit >= TagCodeWidth)) begin
      $fatal(1, "backdoor: no bit %0d of a tag codeword", code_bit);
    end
    if (code_bit < TagWidth) begin
      file = way / 2;
      bit_index = (way % 2) * BackdoorSlotWidth + code_bit;
    end else begin
      file = 4;
      bit_index = way * TagCheckWidth + code_bit - TagWidth;
    end
    return backdoor_tag_file_bit(core, copy, file, set, bit_index, op, value);
  endfunction

  function automatic mesi_e backdoor_line_state(int core, set_t set, int way);
    case (core)
      0: return gen_core[0].dut.u_tag_array.lines_q[set][way].state;
      1: return gen_core[1].dut.u_tag_array.lines_q[set][way].state;
      2: return gen_core[2].dut.u_tag_array.lines_q[set][way].state;
      3: return gen_core[3].dut.u_tag_array.lines_q[set][way].state;
      default: $fatal(1, "backdoor: no core %0d", core);
    endcase
    return MesiI;
  endfunction
