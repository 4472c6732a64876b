// ============================================================================
// el_hex_file.svh : $readmemh text reader with address records
// ============================================================================

class el_hex_file;
  longint unsigned address[$];
  logic    [255:0] word   [$];

  local function bit is_hex(byte character);
    return (character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
        (character >= "A" && character <= "F");
  endfunction

  // Reads every word with its word address; returns 0 when the file cannot be opened.
  function bit load(string name);
    int              handle;
    string           line;
    string           token;
    longint unsigned next;
    logic    [255:0] value;
    byte             character;
    int              status;
    address.delete();
    word.delete();
    handle = $fopen(name, "r");
    if (handle == 0) return 0;
    next = 0;
    while ($fgets(line, handle) > 0) begin
      token = "";
      for (int position = 0; position <= line.len(); position++) begin
        character = position < line.len() ? line[position] : 8'h20;
        if (character == "/" && position + 1 < line.len() && line[position+1] == "/")
          character = 8'h0a;
        if (is_hex(character) || character == "@" || character == "_") begin
          if (character != "_") token = {token, string'(character)};
        end else if (token.len() > 0) begin
          if (token[0] == "@") begin
            status = $sscanf(token.substr(1, token.len() - 1), "%h", value);
            if (status == 1) next = longint'(value);
          end else begin
            status = $sscanf(token, "%h", value);
            if (status == 1) begin
              address.push_back(next);
              word.push_back(value);
              next++;
            end
          end
          token = "";
        end
        if (character == 8'h0a) break;
      end
    end
    $fclose(handle);
    return 1;
  endfunction
endclass
