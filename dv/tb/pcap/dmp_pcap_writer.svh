// Classic pcap writer, link type Ethernet

typedef byte unsigned pcap_octets_t[$];

class dmp_pcap_writer;
  string path;
  int fd;
  int frames;

  // Every frame written, kept for the decode check
  pcap_octets_t written[$];
  bit mac_error[$];
  bit ber_clean[$];
  string notes[$];

  function new(string path);
    this.path = path;
  endfunction

  function void put32(int unsigned value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function void put16(shortint unsigned value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  // Global header: microsecond magic, version 2.4, snap length 65535, Ethernet
  function bit open();
    void'($system($sformatf("mkdir -p $(dirname %s)", path)));
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      $display("ERROR pcap: cannot open %s", path);
      return 1'b0;
    end
    put32(32'hA1B2_C3D4);
    put16(16'd2);
    put16(16'd4);
    put32(32'd0);
    put32(32'd0);
    put32(32'd65535);
    put32(32'd1);
    return 1'b1;
  endfunction

  // One record, stamped with the time of day in ns
  function void add(pcap_octets_t octets, longint unsigned time_ns, bit mac_error = 1'b0,
                    bit ber_clean = 1'b1, string note = "");
    longint unsigned seconds = time_ns / 64'd1_000_000_000;
    longint unsigned microseconds = (time_ns % 64'd1_000_000_000) / 64'd1000;
    if (fd == 0) return;
    put32(seconds[31:0]);
    put32(microseconds[31:0]);
    put32(octets.size());
    put32(octets.size());
    foreach (octets[i]) $fwrite(fd, "%c", octets[i]);
    written.push_back(octets);
    this.mac_error.push_back(mac_error);
    this.ber_clean.push_back(ber_clean);
    notes.push_back(note);
    frames++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
