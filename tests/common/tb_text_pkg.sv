// tb_text_pkg: text helpers of the companion blocks' top-level benches, which read the reference
// models' vector and summary files: line trimming, token splitting and counting, the summary-file
// reader.
package tb_text_pkg;

  function automatic string trim_line(string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\r" || line[last] == " ")) last--;
    return line.substr(0, last);
  endfunction

  // The whitespace-separated tokens of a line.
  function automatic void split_tokens(string line, ref string tokens[$]);
    int start;
    tokens.delete();
    start = -1;
    for (int index = 0; index <= line.len(); index++) begin
      if (index == line.len() || line[index] == " " || line[index] == "\t" || line[index] == "\n"
          || line[index] == "\r") begin
        if (start >= 0) tokens.push_back(line.substr(start, index - 1));
        start = -1;
      end else if (start < 0) begin
        start = index;
      end
    end
  endfunction

  function automatic int count_tokens(string line);
    int  tokens;
    bit  in_token;
    byte character;
    tokens   = 0;
    in_token = 1'b0;
    for (int index = 0; index < line.len(); index++) begin
      character = line[index];
      if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
        in_token = 1'b0;
      end else if (!in_token) begin
        in_token = 1'b1;
        tokens++;
      end
    end
    return tokens;
  endfunction

  // Reads the model's <case>.sum: one line "SUMMARY <case> key=value ...". A missing file, another
  // case's line or a missing or malformed figure the bench compares with is fatal.
  class summary_file;
    string values[string];
    string path;

    function automatic void load(string file_path, string case_name);
      int    file;
      string line;
      string token;
      int    start;
      int    equals;
      path = file_path;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open summary file %s", path);
      if ($fgets(line, file) == 0) $fatal(1, "%s: empty", path);
      $fclose(file);
      line = {trim_line(line), " "};
      if (line.len() < 9 || line.substr(0, 7) != "SUMMARY ")
        $fatal(1, "%s: not a SUMMARY line", path);
      start = 8;
      for (int index = start; index < line.len(); index++) begin
        if (line[index] == " ") begin
          token = line.substr(start, index - 1);
          start = index + 1;
          if (token.len() == 0) continue;
          equals = -1;
          for (int scan = 0; scan < token.len(); scan++) begin
            if (token[scan] == "=" && equals < 0) equals = scan;
          end
          if (equals < 0) begin
            values["case"] = token;
          end else begin
            values[token.substr(0, equals-1)] = token.substr(equals + 1, token.len() - 1);
          end
        end
      end
      if (!values.exists("case") || values["case"] != case_name) begin
        $fatal(1, "%s: the summary of another case", path);
      end
    endfunction

    function automatic int unsigned number(string key);
      string text;
      if (!values.exists(key)) $fatal(1, "%s: no figure '%s'", path, key);
      text = values[key];
      if (text.len() == 0) $fatal(1, "%s: figure '%s' is empty", path, key);
      for (int index = 0; index < text.len(); index++) begin
        if (text[index] < "0" || text[index] > "9") begin
          $fatal(1, "%s: figure %s = '%s' is not a count", path, key, text);
        end
      end
      return text.atoi();
    endfunction

    // A real figure, or "none"; anything else is fatal.
    function automatic bit real_number(string key, output real value);
      string text;
      if (!values.exists(key)) $fatal(1, "%s: no figure '%s'", path, key);
      text  = values[key];
      value = 0.0;
      if (text == "none") return 1'b0;
      if (text.len() == 0) $fatal(1, "%s: figure '%s' is empty", path, key);
      for (int index = 0; index < text.len(); index++) begin
        if (!((text[index] >= "0" && text[index] <= "9") || text[index] == "." ||
              text[index] == "-")) begin
          $fatal(1, "%s: figure %s = '%s' is not a number", path, key, text);
        end
      end
      value = text.atoreal();
      return 1'b1;
    endfunction

    function automatic string text(string key);
      return values.exists(key) ? values[key] : "none";
    endfunction
  endclass

endpackage
