// Testbench script reader

package trn_tb_script_pkg;

  // Read the next command and up to four numbers, skipping blank and comment lines
  function automatic bit next_command(input int fd, output string line, output string command,
                                      output longint a, output longint b, output longint c,
                                      output longint d);
    int count;
    line = "";
    command = "";
    a = 0;
    b = 0;
    c = 0;
    d = 0;
    while (!$feof(fd)) begin
      count = $fgets(line, fd);
      if (count <= 1 || line.substr(0, 0) == "#") continue;
      count = $sscanf(line, "%s %d %d %d %d", command, a, b, c, d);
      return 1'b1;
    end
    return 1'b0;
  endfunction

endpackage
