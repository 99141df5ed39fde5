class ewh_tb_way_backdoor extends ewh_way_backdoor;
  // one call site each of the module's case statements, as in ewh_tb_backdoor
  local function logic data_bit(int core, int set, int way, int word, int code_bit, int op,
                                logic value);
    return backdoor_data_bit(core, set, way, word, code_bit, op, value);
  endfunction

  local function logic tag_bit(int core, int copy, int set, int way, int code_bit, int op,
                               logic value);
    return backdoor_tag_bit(core, copy, set, way, code_bit, op, value);
  endfunction

  virtual function mesi_e line_state(int core, set_t set, way_t way);
    return backdoor_line_state(core, set, int'(way));
  endfunction

  virtual function logic [DataCodeWidth-1:0] data_code(int core, set_t set, way_t way, int word);
    logic [DataCodeWidth-1:0] code;
    for (int code_bit = 0; code_bit < DataCodeWidth; code_bit++)
    code[code_bit] = data_bit(core, int'(set), int'(way), word, code_bit, BackdoorRead, 1'b0);
    return code;
  endfunction

  virtual function logic [TagCodeWidth-1:0] tag_code(int core, tag_copy_e copy, set_t set,
                                                     way_t way);
    logic [TagCodeWidth-1:0] code;
    for (int code_bit = 0; code_bit < TagCodeWidth; code_bit++)
    code[code_bit] = tag_bit(core, int'(copy), int'(set), int'(way), code_bit, BackdoorRead, 1'b0);
    return code;
  endfunction

  virtual function void stick_data(int core, set_t set, way_t way, int word, int code_bit,
                                   bit value);
    void'(data_bit(core, int'(set), int'(way), word, code_bit, BackdoorStick, value));
  endfunction

  virtual function void release_data(int core, set_t set, way_t way, int word, int code_bit);
    void'(data_bit(core, int'(set), int'(way), word, code_bit, BackdoorRelease, 1'b0));
  endfunction

  virtual function void stick_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit,
                                  bit value);
    void'(tag_bit(core, int'(copy), int'(set), int'(way), code_bit, BackdoorStick, value));
  endfunction

  virtual function void release_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit);
    void'(tag_bit(core, int'(copy), int'(set), int'(way), code_bit, BackdoorRelease, 1'b0));
  endfunction

  virtual function void flip_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit);
    void'(tag_bit(core, int'(copy), int'(set), int'(way), code_bit, BackdoorFlip, 1'b0));
  endfunction
endclass

function automatic ewh_way_backdoor make_way_backdoor();
  ewh_tb_way_backdoor created = new();
  return created;
endfunction
