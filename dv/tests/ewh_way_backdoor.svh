// Backdoor access by set and way, with stuck bits in the tags as well as in the data. The
// concrete class lives in ewh_tb_top beside the other backdoor.
virtual class ewh_way_backdoor;
  pure virtual function mesi_e line_state(int core, set_t set, way_t way);
  pure virtual function logic [DataCodeWidth-1:0] data_code(int core, set_t set, way_t way,
                                                            int word);
  pure virtual function logic [TagCodeWidth-1:0] tag_code(int core, tag_copy_e copy, set_t set,
                                                          way_t way);
  // a stuck bit holds its value through every later write until it is released
  pure virtual function void stick_data(int core, set_t set, way_t way, int word, int code_bit,
                                        bit value);
  pure virtual function void release_data(int core, set_t set, way_t way, int word, int code_bit);
  pure virtual function void stick_tag(int core, tag_copy_e copy, set_t set, way_t way,
                                       int code_bit, bit value);
  pure virtual function void release_tag(int core, tag_copy_e copy, set_t set, way_t way,
                                         int code_bit);
  pure virtual function void flip_tag(int core, tag_copy_e copy, set_t set, way_t way,
                                      int code_bit);
endclass

// set by ewh_tb_top when the array backdoor is built in
ewh_way_backdoor way_backdoor;
