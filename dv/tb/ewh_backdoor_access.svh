// the test classes reach the module's backdoor functions through this class
class ewh_tb_backdoor extends ewh_array_backdoor;
  virtual function bit flip_data(int core, line_addr_t line, int word, int code_bit);
    int way = backdoor_way_of(core, line);
    if (way < 0) return 0;
    backdoor_data_flip(core, int'(set_of(line)), way, word, code_bit);
    return 1;
  endfunction

  virtual function bit stick_data(int core, line_addr_t line, int word, int code_bit, bit value);
    int way = backdoor_way_of(core, line);
    if (way < 0) return 0;
    backdoor_data_stick(core, int'(set_of(line)), way, word, code_bit, value);
    return 1;
  endfunction

  virtual function bit flip_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit);
    backdoor_tag_flip(core, int'(copy), int'(set), int'(way), code_bit);
    return 1;
  endfunction

  virtual function void flip_data_at(int core, set_t set, way_t way, int word, int code_bit);
    backdoor_data_flip(core, int'(set), int'(way), word, code_bit);
  endfunction

  virtual function logic [DataCodeWidth-1:0] data_code(int core, set_t set, way_t way, int word);
    return backdoor_data_code(core, int'(set), int'(way), word);
  endfunction

  virtual function bit find_way(int core, line_addr_t line, output way_t way);
    int found = backdoor_way_of(core, line);
    way = way_t'(found < 0 ? 0 : found);
    return found >= 0;
  endfunction

  virtual function bit read_data(int core, line_addr_t line, int word,
                                 output logic [DataCodeWidth-1:0] code);
    int way = backdoor_way_of(core, line);
    code = '0;
    if (way < 0) return 0;
    code = backdoor_data_code(core, int'(set_of(line)), way, word);
    return 1;
  endfunction
endclass

function automatic ewh_array_backdoor make_backdoor();
  ewh_tb_backdoor created = new();
  return created;
endfunction
