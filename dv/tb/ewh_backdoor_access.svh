// the test classes reach the module's backdoor functions through this class
class ewh_tb_backdoor extends ewh_array_backdoor;
  // Every access goes through data_bit, tag_bit and line_state. Verilator copies a module
  // function into each of its call sites but never a class method, so the case statements over
  // the arrays are built once.
  local function logic data_bit(int core, int set, int way, int word, int code_bit, int op,
                                logic value);
    return backdoor_data_bit(core, set, way, word, code_bit, op, value);
  endfunction

  local function logic tag_bit(int core, int copy, int set, int way, int code_bit, int op,
                               logic value);
    return backdoor_tag_bit(core, copy, set, way, code_bit, op, value);
  endfunction

  local function mesi_e line_state(int core, set_t set, int way);
    return backdoor_line_state(core, set, way);
  endfunction

  local function logic [DataCodeWidth-1:0] data_codeword(int core, int set, int way, int word);
    logic [DataCodeWidth-1:0] code;
    for (int code_bit = 0; code_bit < DataCodeWidth; code_bit++) begin
      code[code_bit] = data_bit(core, set, way, word, code_bit, BackdoorRead, 1'b0);
    end
    return code;
  endfunction

  local function logic [TagCodeWidth-1:0] tag_codeword(int core, int copy, int set, int way);
    logic [TagCodeWidth-1:0] code;
    for (int code_bit = 0; code_bit < TagCodeWidth; code_bit++) begin
      code[code_bit] = tag_bit(core, copy, set, way, code_bit, BackdoorRead, 1'b0);
    end
    return code;
  endfunction

  // the way of a valid line, from the state flops and the control copy's tags, or -1
  local function int way_of(int core, line_addr_t line);
    mesi_e state;
    tag_t  tag;
    for (int way = 0; way < Ways; way++) begin
      state = line_state(core, set_of(line), way);
      tag = tag_t'(tag_codeword(core, CopyControl, int'(set_of(line)), way));
      if ((state != MesiI) && (tag == tag_of(line))) return way;
    end
    return -1;
  endfunction

  virtual function bit flip_data(int core, line_addr_t line, int word, int code_bit);
    int way = way_of(core, line);
    if (way < 0) return 0;
    void'(data_bit(core, int'(set_of(line)), way, word, code_bit, BackdoorFlip, 1'b0));
    return 1;
  endfunction

  virtual function bit stick_data(int core, line_addr_t line, int word, int code_bit, bit value);
    int way = way_of(core, line);
    if (way < 0) return 0;
    void'(data_bit(core, int'(set_of(line)), way, word, code_bit, BackdoorStick, value));
    return 1;
  endfunction

  virtual function bit flip_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit);
    void'(tag_bit(core, int'(copy), int'(set), int'(way), code_bit, BackdoorFlip, 1'b0));
    return 1;
  endfunction

  virtual function void flip_data_at(int core, set_t set, way_t way, int word, int code_bit);
    void'(data_bit(core, int'(set), int'(way), word, code_bit, BackdoorFlip, 1'b0));
  endfunction

  virtual function logic [DataCodeWidth-1:0] data_code(int core, set_t set, way_t way, int word);
    return data_codeword(core, int'(set), int'(way), word);
  endfunction

  virtual function logic [TagCodeWidth-1:0] tag_code(int core, tag_copy_e copy, set_t set,
                                                     way_t way);
    return tag_codeword(core, int'(copy), int'(set), int'(way));
  endfunction

  virtual function mesi_e way_state(int core, set_t set, way_t way);
    return line_state(core, set, int'(way));
  endfunction

  virtual function bit find_way(int core, line_addr_t line, output way_t way);
    int found = way_of(core, line);
    way = way_t'(found < 0 ? 0 : found);
    return found >= 0;
  endfunction

  virtual function bit read_data(int core, line_addr_t line, int word,
                                 output logic [DataCodeWidth-1:0] code);
    int way = way_of(core, line);
    code = '0;
    if (way < 0) return 0;
    code = data_codeword(core, int'(set_of(line)), way, word);
    return 1;
  endfunction
endclass

function automatic ewh_array_backdoor make_backdoor();
  ewh_tb_backdoor created = new();
  return created;
endfunction
