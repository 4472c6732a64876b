// ============================================================================
// el_reg_table.svh : the register table read from its CSV source
// ============================================================================

// The register table as the testbench reads it from sw/el_regs.csv, the source
// that the register header and the register list of the interface
// specification are generated from. Each row is one field: register, offset,
// field, lsb, width, access, reset, description. The description is the last
// cell and holds no comma.
class el_reg_table;
  el_reg_word words[$];

  // A number cell: hexadecimal after 0x, decimal otherwise
  static function longint number(string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x")
      return longint'(text.substr(2, text.len() - 1).atohex());
    return longint'(text.atoi());
  endfunction

  static function void split(string line, output string cells[$]);
    int start = 0;
    cells.delete();
    for (int position = 0; position <= line.len(); position++) begin
      if (position == line.len() || line[position] == ",") begin
        cells.push_back(position > start ? line.substr(start, position - 1) : "");
        start = position + 1;
      end
    end
  endfunction

  local function el_reg_word word_at(bit [11:0] offset, string name);
    foreach (words[index]) if (words[index].offset == offset) return words[index];
    begin
      el_reg_word word = new();
      word.offset = offset;
      word.name   = name;
      words.push_back(word);
      return word;
    end
  endfunction

  // Returns 0 when the file is missing, a row does not have eight cells or the
  // table holds no register.
  function bit load(string path);
    int         file;
    string      line;
    string      cells [$];
    int         row = 0;
    el_reg_word word;
    longint     offset;
    int         lsb;
    int         width;
    longint     reset;
    words.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      el_report::error({"cannot read the register table ", path});
      return 0;
    end
    while ($fgets(line, file) > 0) begin
      while (line.len() > 0 && (line[line.len() - 1] == "\n" || line[line.len() - 1] == "\r"))
        line = line.substr(0, line.len() - 2);
      row++;
      if (row == 1 || line.len() == 0) continue;
      split(line, cells);
      if (cells.size() != 8) begin
        el_report::error($sformatf("register table %s row %0d: %0d cells, expected 8", path, row,
                                   cells.size()));
        $fclose(file);
        return 0;
      end
      offset = number(cells[1]);
      lsb    = cells[3].atoi();
      width  = cells[4].atoi();
      reset  = number(cells[6]);
      for (int index = 0; index < width; index++) begin
        int position = lsb + index;
        word = word_at(12'(offset) + 12'(4 * (position / 32)),
                       position >= 32 ? {cells[0], " (high word)"} : cells[0]);
        word.covered[position % 32] = 1'b1;
        word.reset[position % 32]   = reset[index];
        if (cells[5] == "RW") word.writable[position % 32] = 1'b1;
      end
    end
    $fclose(file);
    words.sort(entry) with (entry.offset);
    return words.size() > 0;
  endfunction
endclass
