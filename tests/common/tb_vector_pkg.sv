// tb_vector_pkg: the per-cycle vector files (<case>.vec from each block's reference model) of the
// companion blocks' top-level benches: their reader, their cycle timing, the plusarg helpers.
package tb_vector_pkg;
  import tb_text_pkg::*;

  // The vectors' cycle: the project's 25 MHz clock; inputs change DriveSkew after the rising edge
  // that starts a cycle, outputs are sampled SampleSkew before the edge that ends it.
  localparam realtime ClkPeriod = 40ns;
  localparam realtime ClkHalf = ClkPeriod / 2;
  localparam realtime DriveSkew = 1ns;
  localparam realtime SampleSkew = 1ns;
  // Cycles a case may run beyond its own length before the watchdog stops it.
  localparam int WATCHDOG_MARGIN = 64;
  // Mismatches printed when +max_print is not given.
  localparam int PRINT_LIMIT_DEFAULT = 10;

  localparam int HEX_DIGIT_W = 4;
  localparam int VALUE_W = 64;

  // A plusarg +<name>=<text> the bench cannot run without; its absence is fatal.
  function automatic string required_plusarg(string name, string placeholder);
    string value;
    if (!$value$plusargs({name, "=%s"}, value)) $fatal(1, "no +%s=%s given", name, placeholder);
    return value;
  endfunction

  // A count +<name>=<decimal>, or the default when the plusarg is absent.
  function automatic int unsigned plusarg_count(string name, int unsigned default_value);
    int unsigned value;
    if (!$value$plusargs({name, "=%d"}, value)) value = default_value;
    return value;
  endfunction

  // A reset pulse inside one cycle, which no rising edge of clk sees: rst_n falls
  // ResetPulseDelay after the falling clock edge and rises ResetPulseWidth later, 8 ns before the
  // next rising edge.
  localparam realtime ResetPulseDelay = 2ns;
  localparam realtime ResetPulseWidth = 10ns;

  // The cycles a summary figure lists: "none", or decimal cycle numbers in rising order joined by
  // commas. Anything else is fatal.
  function automatic void cycle_list(string path, string key, string text,
                                     ref bit listed[int unsigned]);
    int          start;
    int unsigned cycle;
    int unsigned previous;
    bit          first;
    listed.delete();
    if (text == "none") return;
    start = 0;
    first = 1'b1;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == ",") begin
        if (index == start) $fatal(1, "%s: figure %s = '%s' has an empty entry", path, key, text);
        for (int position = start; position < index; position++) begin
          if (text[position] < "0" || text[position] > "9") begin
            $fatal(1, "%s: figure %s = '%s' is not a list of cycles", path, key, text);
          end
        end
        cycle = unsigned'(text.substr(start, index - 1).atoi());
        if (!first && cycle <= previous) begin
          $fatal(1, "%s: figure %s = '%s' is not in rising order", path, key, text);
        end
        listed[cycle] = 1'b1;
        previous = cycle;
        first = 1'b0;
        start = index + 1;
      end
    end
  endfunction

  // The value of one hexadecimal digit; false when the character is not one.
  function automatic bit hex_digit(byte character, output int unsigned value);
    int code;
    code  = int'(character);
    value = 0;
    if (code >= int'("0") && code <= int'("9")) value = code - int'("0");
    else if (code >= int'("a") && code <= int'("f")) value = code - int'("a") + 10;
    else if (code >= int'("A") && code <= int'("F")) value = code - int'("A") + 10;
    else return 1'b0;
    return 1'b1;
  endfunction

  // Reads a <case>.vec file into cycles, one ROW_T a cycle line, which the bench's unpack builds
  // from the line's field values in file order. Lines starting with '#' are comments; the one that
  // starts with params_key must read expected_params exactly, and the one that starts with
  // fields_key must read expected_fields (a prefix, then the bench's field names). A missing file,
  // a parameter line that names another parameter set, a field list in another order, a cycle line
  // before those two, and any short, long, non-hexadecimal or out-of-range line are fatal, with
  // the file and line. With fixed_digits every field must also have exactly the digits its width
  // takes.
  virtual class vector_reader #(
      type ROW_T = int
  );
    ROW_T            cycles          [$];
    int              line_numbers    [$];

    protected string params_key;
    protected string expected_params;
    protected string fields_key;
    protected string expected_fields;
    protected string field_names     [$];
    protected int    field_widths    [$];
    protected bit    fixed_digits;

    // The bench's row from the values of one cycle line, field_values[index] its index-th field.
    pure virtual function ROW_T unpack(longint unsigned field_values[]);

    // The file's format as the bench expects it; names one space apart, widths in the same order.
    protected function automatic void expect_format(
        string params_key_text, string params_text, string fields_key_text, string fields_prefix,
        string names, int widths[], bit digits_fixed = 1'b0);
      params_key = params_key_text;
      expected_params = params_text;
      fields_key = fields_key_text;
      expected_fields = {fields_prefix, names};
      split_tokens(names, field_names);
      field_widths.delete();
      foreach (widths[index]) field_widths.push_back(widths[index]);
      fixed_digits = digits_fixed;
      if (field_names.size() != field_widths.size()) begin
        $fatal(1, "vector reader: %0d field names and %0d widths", field_names.size(),
               field_widths.size());
      end
    endfunction

    local function automatic bit starts_with(string line, string key);
      return line.len() >= key.len() && line.substr(0, key.len() - 1) == key;
    endfunction

    // One field: hexadecimal digits only, the digit count its width takes when fixed_digits, and
    // a value that fits the width.
    local function automatic longint unsigned field_value(string path, int line_number, int index,
                                                          string token);
      longint unsigned value;
      int unsigned     digit;
      int              width;
      int              digits;
      string           name;
      name   = field_names[index];
      width  = field_widths[index];
      digits = (width + HEX_DIGIT_W - 1) / HEX_DIGIT_W;
      if (fixed_digits && token.len() != digits) begin
        $fatal(1, "%s:%0d: field %s '%s' has %0d digits, its port %0d bits needs %0d", path,
               line_number, name, token, token.len(), width, digits);
      end
      value = 0;
      for (int position = 0; position < token.len(); position++) begin
        if (!hex_digit(token[position], digit)) begin
          $fatal(1, "%s:%0d: field %s '%s' is not hexadecimal", path, line_number, name, token);
        end
        if (value[VALUE_W-1-:HEX_DIGIT_W] != 0) begin
          $fatal(1, "%s:%0d: field %s '%s' does not fit %0d bits", path, line_number, name, token,
                 width);
        end
        value = (value << HEX_DIGIT_W) | longint'(digit);
      end
      if (width < VALUE_W && value >= (64'd1 << width)) begin
        $fatal(1, "%s:%0d: field %s = %h does not fit %0d bits", path, line_number, name, value,
               width);
      end
      return value;
    endfunction

    function automatic void read(string path);
      int              file;
      int              line_number;
      string           line;
      string           tokens      [ $];
      bit              params_seen;
      bit              names_seen;
      longint unsigned values      [];
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open vector file %s", path);
      line_number = 0;
      params_seen = 1'b0;
      names_seen  = 1'b0;
      values      = new[field_names.size()];
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        if (line.len() == 0 || line[0] == "\n") continue;
        if (line[0] == "#") begin
          if (starts_with(line, params_key)) begin
            if (trim_line(line) != expected_params) begin
              $fatal(1, "%s:%0d: vectors for another parameter set: '%s', the bench is '%s'", path,
                     line_number, trim_line(line), expected_params);
            end
            params_seen = 1'b1;
          end else if (starts_with(line, fields_key)) begin
            if (trim_line(line) != expected_fields) begin
              $fatal(1, "%s:%0d: field list '%s' is not the bench's '%s'", path, line_number,
                     trim_line(line), expected_fields);
            end
            names_seen = 1'b1;
          end
          continue;
        end
        if (!params_seen || !names_seen) begin
          $fatal(1, "%s:%0d: cycle line before the parameter and field-list lines", path,
                 line_number);
        end
        split_tokens(line, tokens);
        if (tokens.size() != field_names.size()) begin
          $fatal(1, "%s:%0d: %0d fields where %0d are expected", path, line_number, tokens.size(),
                 field_names.size());
        end
        foreach (tokens[index])
        values[index] = field_value(path, line_number, index, tokens[index]);
        cycles.push_back(unpack(values));
        line_numbers.push_back(line_number);
      end
      $fclose(file);
      if (!params_seen || !names_seen) $fatal(1, "%s: no parameter or field-list line", path);
      if (cycles.size() == 0) $fatal(1, "%s: no cycles", path);
    endfunction
  endclass

endpackage
