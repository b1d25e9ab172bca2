// Top-level testbench error count and shared helpers
package fnp_tb_pkg;

  int unsigned error_count = 0;

  function automatic void tb_error(string message);
    $display("ERROR: %0t: %s", $time, message);
    error_count++;
  endfunction

  // Line reading for the case images
  function automatic string strip_line(string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == 8'd13 || line[last] == " "
                         || line[last] == "\t")) begin
      last--;
    end
    return (last < 0) ? "" : line.substr(0, last);
  endfunction

  function automatic bit is_blank_or_comment(string line);
    int first;
    first = 0;
    while (first < line.len() && (line[first] == " " || line[first] == "\t")) begin
      first++;
    end
    return (first == line.len()) || (line[first] == "#");
  endfunction

  // Next line of an image that is neither blank nor a comment, stripped, or 0 at the end
  function automatic bit next_line(input int file, inout int line_number, output string line);
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) return 1'b0;
      line_number++;
      line = strip_line(line);
      if (!is_blank_or_comment(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

endpackage
