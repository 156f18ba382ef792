// Commit log in the format of Spike's --log-commits, written from retirement records (of the
// model in model-only runs, of the core's trace otherwise) so the two logs can be compared
// line by line. Traps produce no line, as in Spike.
class wh_commit_log;

  int fd;
  string path;

  function bit open(string path);
    this.path = path;
    fd = $fopen(path, "w");
    return fd != 0;
  endfunction

  // Starts the log again, empty (the run restarts after a reset).
  function void restart();
    if (fd == 0) return;
    $fclose(fd);
    fd = $fopen(path, "w");
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  // One line per record, written field by field (no string is built per retirement).
  function void write(wh_retire_t r);
    if (fd == 0 || r.trap) return;
    if (r.rvc) $fwrite(fd, "core   0: %0d 0x%h (0x%h)", r.priv, r.pc, r.instr[15:0]);
    else $fwrite(fd, "core   0: %0d 0x%h (0x%h)", r.priv, r.pc, r.instr);
    // Spike pads the register number to two characters.
    if (r.rd_valid && r.rd < 10) $fwrite(fd, " x%0d  0x%h", r.rd, r.rd_data);
    else if (r.rd_valid) $fwrite(fd, " x%0d 0x%h", r.rd, r.rd_data);
    if (r.ld_valid) $fwrite(fd, " mem 0x%h", r.ld_addr);
    if (r.st_valid) begin
      unique case (r.st_size)
        2'b00:   $fwrite(fd, " mem 0x%h 0x%h", r.st_addr, r.st_data[7:0]);
        2'b01:   $fwrite(fd, " mem 0x%h 0x%h", r.st_addr, r.st_data[15:0]);
        2'b10:   $fwrite(fd, " mem 0x%h 0x%h", r.st_addr, r.st_data[31:0]);
        default: $fwrite(fd, " mem 0x%h 0x%h", r.st_addr, r.st_data);
      endcase
    end
    $fwrite(fd, "\n");
  endfunction

endclass
