// Beamformer testbench: cycle count, messages, script tokens and the memory image
package pst_bf_tb_pkg;

  // Registers the testbench reads itself
  localparam logic [9:0] REG_ID = 10'h000;
  localparam logic [9:0] REG_COMPLETION = 10'h018;
  localparam logic [9:0] REG_COMPLETION_OVERFLOW = 10'h01C;
  localparam logic [9:0] REG_COMPLETION_SATURATED = 10'h020;
  localparam logic [31:0] ID_VALUE = 32'h5042_0100;

  // Advanced by tb_bf_top on every rising clock edge
  longint unsigned tb_cycle = 0;

  // Last cycle with an APB transfer, an AXI handshake, a token or a finished command
  longint unsigned tb_progress_cycle = 0;

  function automatic void tb_fail(string message);
    $display("[%0d] FAIL %s", tb_cycle, message);
    $fatal(1, "testbench check failed");
  endfunction

  function automatic void tb_info(string message);
    $display("[%0d] %s", tb_cycle, message);
  endfunction

  function automatic void tb_progress();
    tb_progress_cycle = tb_cycle;
  endfunction

  typedef string token_list_t[$];

  function automatic bit is_space(byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  // Whitespace-separated words, up to a '#'
  function automatic token_list_t split(string line);
    token_list_t tokens;
    string word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (is_space(line[i])) begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) tokens.push_back(word);
    return tokens;
  endfunction

  // Hex with an optional 0x and underscores
  function automatic bit parse_hex(string text, output logic [63:0] value);
    int  first = 0;
    int  digits = 0;
    byte character;
    value = '0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) first = 2;
    for (int i = first; i < text.len(); i++) begin
      character = text[i];
      if (character == "_") continue;
      if (character >= "0" && character <= "9") value = {value[59:0], 4'(int'(character) - "0")};
      else if (character >= "a" && character <= "f")
        value = {value[59:0], 4'(int'(character) - "a" + 10)};
      else if (character >= "A" && character <= "F")
        value = {value[59:0], 4'(int'(character) - "A" + 10)};
      else return 0;
      digits++;
    end
    return digits > 0 && digits <= 16;
  endfunction

  // Decimal, a trailing d allowed
  function automatic bit parse_decimal(string text, output longint unsigned value);
    int  last = text.len();
    byte character;
    value = 0;
    if (last > 1 && (text[last-1] == "d" || text[last-1] == "D")) last--;
    if (last == 0) return 0;
    for (int i = 0; i < last; i++) begin
      character = text[i];
      if (character == "_") continue;
      if (character < "0" || character > "9") return 0;
      value = value * 10 + longint'(character) - 64'd48;
    end
    return 1;
  endfunction

  // Sparse 16-byte words, zero where never loaded or written
  class pst_bf_tb_memory;
    logic [127:0] words[longint unsigned];

    function void load(string path);
      int fd;
      string line;
      token_list_t tokens;
      logic [63:0] address;
      logic [63:0] high;
      logic [63:0] low;
      int number = 0;

      fd = $fopen(path, "r");
      if (fd == 0) tb_fail($sformatf("cannot open %s", path));
      while ($fgets(
          line, fd
      ) != 0) begin
        number++;
        tokens = split(line);
        if (tokens.size() == 0) continue;
        if (tokens.size() != 2 || !parse_hex(
                tokens[0], address
            ) || tokens[1].len() != 32 || !parse_hex(
                tokens[1].substr(0, 15), high
            ) || !parse_hex(
                tokens[1].substr(16, 31), low
            ))
          tb_fail($sformatf("%s line %0d: expected an address and 32 hex digits", path, number));
        if (address[3:0] != 0)
          tb_fail($sformatf("%s line %0d: address %h is not 16-byte aligned", path, number, address
                  ));
        words[longint'(address[39:4])] = {high, low};
      end
      $fclose(fd);
      tb_info($sformatf("%s: %0d words", path, words.num()));
    endfunction

    function logic [127:0] read(longint unsigned address);
      longint unsigned word = (address >> 4) & 64'hFF_FFFF_FFFF;
      if (words.exists(word)) return words[word];
      return '0;
    endfunction

    function void write(longint unsigned address, logic [127:0] data, logic [15:0] strobe);
      logic [127:0] word = read(address);
      for (int b = 0; b < 16; b++) if (strobe[b]) word[8*b+:8] = data[8*b+:8];
      words[(address>>4)&64'hFF_FFFF_FFFF] = word;
    endfunction

    // Every 16-byte word that meets [address, address + bytes)
    function void dump(string path, longint unsigned address, longint unsigned bytes);
      int fd;
      logic [39:0] word_address;
      longint unsigned last = address + bytes;

      fd = $fopen(path, "w");
      if (fd == 0) tb_fail($sformatf("cannot write %s", path));
      for (longint unsigned a = address & ~64'hF; a < last; a += 16) begin
        word_address = 40'(a);
        $fdisplay(fd, "%h %h", word_address, read(a));
      end
      $fclose(fd);
    endfunction
  endclass

endpackage
