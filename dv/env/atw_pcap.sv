// Frame capture to pcap

package atw_pcap_pkg;

  class atw_pcap;
    int fd;
    string path;
    int frames;

    function new();
      fd = 0;
      frames = 0;
    endfunction

    // Write a 32-bit field least significant byte first
    local function void put32(int unsigned value);
      for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
    endfunction

    local function void put16(shortint unsigned value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    // Open a capture with nanosecond timestamps and linktype Ethernet. The
    // frames carry their FCS, so the reader must assume an FCS is present.
    function bit open(string file_path);
      int slash;
      path = file_path;
      slash = -1;
      for (int i = 0; i < path.len(); i++) if (path[i] == "/") slash = i;
      if (slash > 0) void'($system({"mkdir -p ", path.substr(0, slash - 1)}));
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        $display("pcap: cannot open %s", path);
        return 0;
      end
      put32(32'hA1B2_3C4D);
      put16(16'd2);
      put16(16'd4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
      frames = 0;
      return 1;
    endfunction

    // Record one frame at a simulation time in nanoseconds
    function void write(byte unsigned frame[$], longint unsigned time_ns);
      if (fd == 0) return;
      put32(int'(time_ns / 64'd1_000_000_000));
      put32(int'(time_ns % 64'd1_000_000_000));
      put32(frame.size());
      put32(frame.size());
      foreach (frame[i]) $fwrite(fd, "%c", frame[i]);
      frames++;
    endfunction

    // Record only frames that carry a PTP message and ended without err.
    // Returns 1 if the frame was written.
    function bit write_ptp(byte unsigned frame[$], bit err, longint unsigned time_ns);
      if (err || !atw_ref_pkg::atw_parse(frame).is_ptp) return 0;
      write(frame, time_ns);
      return 1;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

endpackage
