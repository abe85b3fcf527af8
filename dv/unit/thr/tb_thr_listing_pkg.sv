// Threshold table listing reader

package tb_thr_listing_pkg;

  // Read the listing of the acquisition specification into entries[k][n] for
  // k = 1 to 7, with k = 0 read as k = 1, and return the number of rows read
  function automatic int read_listing(input string path, output int entries[8][64]);
    int file;
    int rows;
    int passes;
    int fields;
    int value[7];
    string line;
    bit in_listing;
    rows = 0;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    in_listing = 1'b0;
    while (!$feof(file) && rows < 62) begin
      void'($fgets(line, file));
      if (!in_listing) begin
        in_listing = (line.len() > 12 && line.substr(0, 12) == "    n    k = ");
        continue;
      end
      fields = $sscanf(line, "%d %d %d %d %d %d %d %d", passes, value[0], value[1], value[2],
                       value[3], value[4], value[5], value[6]);
      if (fields != 8 || passes != rows + 2) break;
      for (int k = 1; k < 8; k++) entries[k][passes] = value[k-1];
      entries[0][passes] = value[0];
      rows++;
    end
    $fclose(file);
    return rows;
  endfunction

endpackage
