// RAM backdoor

class pb_tb_backdoor;
  string bank_path;

  function new(string bank_path);
    this.bank_path = bank_path;
  endfunction

  // RAM wrapper instances of the bank
  function string tag_ram();
    return {bank_path, ".u_tag_pipe.u_tag_ram.u_ram"};
  endfunction

  function string data_ram(int half);
    return $sformatf("%s.u_data_pipe.u_half%0d.u_ram", bank_path, half);
  endfunction

  // Row of the tag RAM: way w holds bits [w*TAG_CODE_W +: TAG_CODE_W]
  function void tag_flip(int set, int bit_index);
    pb_ram_backdoor_pkg::flip(tag_ram(), 1'b0, pb_pkg::SETS_PER_BANK, pb_bank_pkg::TAG_ROW_W, set, bit_index);
  endfunction

  function void tag_stick(int set, int bit_index, bit value);
    pb_ram_backdoor_pkg::stick(tag_ram(), 1'b0, pb_pkg::SETS_PER_BANK, pb_bank_pkg::TAG_ROW_W, set, bit_index, value);
  endfunction

  function void tag_unstick(int set);
    pb_ram_backdoor_pkg::unstick(tag_ram(), 1'b0, pb_pkg::SETS_PER_BANK, pb_bank_pkg::TAG_ROW_W, set);
  endfunction

  // Data RAM half (0 for beat 0, 1 for beat 1), row {set, way}
  function void data_flip(int half, int row, int bit_index);
    pb_ram_backdoor_pkg::flip(data_ram(half), 1'b1, pb_pkg::BANK_LINES, pb_bank_pkg::DATA_HALF_W, row, bit_index);
  endfunction

  // The wrappers reached, or empty when the macro models show none of them
  function string where();
    bit found[3];
    foreach (pb_macro_sim_pkg::instance_path[i]) begin
      string path;
      path = pb_macro_sim_pkg::instance_path[i];
      if (starts(path, {tag_ram(), "."})) found[0] = 1;
      if (starts(path, {data_ram(0), "."})) found[1] = 1;
      if (starts(path, {data_ram(1), "."})) found[2] = 1;
    end
    if (!(found[0] && found[1] && found[2])) return "";
    return $sformatf("%s, %s, %s", tag_ram(), data_ram(0), data_ram(1));
  endfunction

  local static function bit starts(string text, string prefix);
    if (text.len() < prefix.len()) return 0;
    return text.substr(0, prefix.len() - 1) == prefix;
  endfunction
endclass
