// Case files of the FMA and divider testbenches
package fnp_tb_lane_cases_pkg;

  // A file begins with "cases N", and every case after it is one line of
  // CASE_WORDS hexadecimal words
  localparam int CASE_WORDS = 4;
  localparam int WORD_W = 32;

  typedef logic [CASE_WORDS-1:0][WORD_W-1:0] case_t;

  // Opens the file named by +cases and reads its case count
  function automatic int open_cases(output int count);
    string path;
    int file;
    if (!$value$plusargs("cases=%s", path)) begin
      $fatal(1, "TEST FAILED: no +cases=FILE given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    if ($fscanf(file, "cases %d\n", count) != 1) begin
      $fatal(1, "TEST FAILED: %s does not begin with its case count", path);
    end
    return file;
  endfunction

  // The next case, or 0 at the end of the file
  function automatic bit read_case(input int file, output case_t words);
    logic [WORD_W-1:0] word[CASE_WORDS];
    int fields;
    fields = $fscanf(file, "%h %h %h %h\n", word[0], word[1], word[2], word[3]);
    for (int index = 0; index < CASE_WORDS; index++) begin
      words[index] = word[index];
    end
    return fields == CASE_WORDS;
  endfunction

endpackage
