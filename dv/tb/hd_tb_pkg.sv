// Unit testbench helpers

package hd_tb_pkg;

  // Read an integer plusarg with a default
  function automatic int arg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Open the file a plusarg names, or the fallback path when one is given
  function automatic int open_arg(input string tb, input string name, input string mode,
                                  input string fallback = "");
    string path;
    int fd;
    if (!$value$plusargs({name, "=%s"}, path)) begin
      if (fallback == "") $fatal(1, "%s: +%s missing", tb, name);
      path = fallback;
    end
    fd = $fopen(path, mode);
    if (fd == 0) $fatal(1, "%s: cannot open %s", tb, path);
    return fd;
  endfunction

  // Read the next integers of a stimulus file, false at its end
  function automatic bit read_ints(input int fd, input int count, output longint values[]);
    values = new[count];
    for (int k = 0; k < count; k++) begin
      if ($fscanf(fd, "%d", values[k]) != 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Read the fields of a record whose tag has been read, stopping the run if they are missing
  function automatic void need_ints(input string tb, input int fd, input int count,
                                    output longint values[]);
    if (!read_ints(fd, count, values)) $fatal(1, "%s: stimulus record cut short", tb);
  endfunction

  // Write one dump line: an optional tag, then the integers
  function automatic void write_ints(input int fd, input string tag, input longint values[]);
    string line;
    line = tag;
    foreach (values[k]) begin
      if (line.len() > 0) line = {line, " "};
      line = {line, $sformatf("%0d", values[k])};
    end
    $fdisplay(fd, "%s", line);
  endfunction

endpackage
