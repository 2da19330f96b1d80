// Register testbench shared state

package wren_csr_tb_pkg;

  // Run state
  longint unsigned cycle;
  int unsigned mismatches;
  int unsigned print_limit = 40;

  // Register header, name to value
  int unsigned header[string];
  bit header_compared[string];

  function automatic void fail(string msg);
    mismatches++;
    if (mismatches <= print_limit) begin
      $display("[%0d] MISMATCH %s", cycle, msg);
    end else if (mismatches == print_limit + 1) begin
      $display("[%0d] further mismatches are counted but not printed", cycle);
    end
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Value of a header define
  function automatic int unsigned h(string name);
    if (!header.exists(name)) begin
      fail($sformatf("header has no define %s", name));
      return 0;
    end
    return header[name];
  endfunction

  // Place a value in a header field
  function automatic int unsigned field(string name, longint unsigned value);
    return int'((value << h({name, "_SHIFT"})) & h({name, "_MASK"}));
  endfunction

  // Read a header field out of a register value
  function automatic int unsigned get_field(string name, int unsigned value);
    return (value & h({name, "_MASK"})) >> h({name, "_SHIFT"});
  endfunction

  function automatic bit is_digit(byte c, bit hex);
    if (c >= "0" && c <= "9") return 1'b1;
    if (hex && ((c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) return 1'b1;
    return 1'b0;
  endfunction

  // Parse a C integer literal with an optional u suffix
  function automatic bit parse_number(string text, output int unsigned value);
    string digits;
    bit hex;
    int unsigned count;
    value  = 0;
    digits = text;
    if (digits.len() > 0 && (digits[digits.len()-1] == "u" || digits[digits.len()-1] == "U")) begin
      digits = digits.substr(0, digits.len() - 2);
    end
    hex = digits.len() > 2 && digits[0] == "0" && (digits[1] == "x" || digits[1] == "X");
    if (hex) begin
      digits = digits.substr(2, digits.len() - 1);
    end
    if (digits.len() == 0 || digits.len() > 10) return 1'b0;
    for (int i = 0; i < digits.len(); i++) begin
      if (!is_digit(digits[i], hex)) return 1'b0;
    end
    if (hex) begin
      count = $sscanf(digits, "%h", value);
    end else begin
      count = $sscanf(digits, "%d", value);
    end
    return count == 1;
  endfunction

  // Load the register header, returning the number of unparsed lines
  function automatic int unsigned load_header(string path);
    int file;
    string line;
    string first;
    string name;
    string text;
    int unsigned value;
    int unsigned tokens;
    int unsigned bad;
    int unsigned line_number;
    bad = 0;
    line_number = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open register header %s", path));
      return 1;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      line_number++;
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"
                                || line[line.len()-1] == " ")) begin
        line = line.substr(0, line.len() - 2);
      end
      first = "";
      name  = "";
      text  = "";
      // Count tokens by content, because the return value is -1 when the line runs out
      void'($sscanf(line, "%s %s %s", first, name, text));
      tokens = (first != "") + (name != "") + (text != "");
      if (tokens == 0) begin
        continue;
      end
      if (first.len() >= 2 && first.substr(
              0, 1
          ) == "/*" && line.substr(
              line.len() - 2, line.len() - 1
          ) == "*/") begin
        continue;
      end
      if ((first == "#ifndef" && tokens == 2)
          || (first == "#define" && tokens == 2 && name == "WREN_REGS_H")
          || first == "#endif") begin
        continue;
      end
      if (first == "#define" && tokens == 3 && parse_number(text, value)) begin
        if (header.exists(name)) begin
          fail($sformatf("header line %0d defines %s twice", line_number, name));
          bad++;
        end
        header[name] = value;
        continue;
      end
      fail($sformatf("header line %0d not parsed: %s", line_number, line));
      bad++;
    end
    $fclose(file);
    return bad;
  endfunction

  // Compare one header define with the RTL's value
  function automatic void compare_define(string name, longint unsigned rtl_value);
    header_compared[name] = 1'b1;
    if (!header.exists(name)) begin
      fail($sformatf("header lacks %s", name));
    end else if (longint'(header[name]) != rtl_value) begin
      fail($sformatf("header %s = 0x%0h, RTL has 0x%0h", name, header[name], rtl_value));
    end
  endfunction

  // Compare a field's shift and mask with the RTL's in-place mask
  function automatic void compare_field(string name, longint unsigned rtl_mask);
    int unsigned shift;
    shift = 0;
    while (shift < 32 && !rtl_mask[shift]) begin
      shift++;
    end
    compare_define({name, "_SHIFT"}, shift);
    compare_define({name, "_MASK"}, rtl_mask);
  endfunction

endpackage
