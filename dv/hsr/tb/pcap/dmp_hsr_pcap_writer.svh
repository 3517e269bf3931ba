// Capture file writer, link type Ethernet

// Redundancy fields of one frame as the reference model reads them
typedef struct {
  dmp_hsr_encap_e encap;
  bit complete;
  bit good;
  bit [15:0] seq;
  bit [3:0] path;
  int lsdu_size;
  bit length_known;
} dmp_hsr_pcap_view_t;

class dmp_hsr_pcap_writer;
  string path;
  int fd;
  int frames;

  // Every frame written, with the model view, for the decode check
  dmp_hsr_octets_t written[$];
  dmp_hsr_pcap_view_t views[$];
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

  // Write the global header with nanosecond stamps
  function bit open();
    void'($system($sformatf("mkdir -p $(dirname %s)", path)));
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      $display("ERROR pcap: cannot open %s", path);
      return 1'b0;
    end
    put32(32'hA1B2_3C4D);
    put16(16'd2);
    put16(16'd4);
    put32(32'd0);
    put32(32'd0);
    put32(32'd65535);
    put32(32'd1);
    return 1'b1;
  endfunction

  // Add one record at a cycle of the 12.5 ns clock
  function void add(dmp_hsr_octets_t octets, longint cycle, dmp_hsr_pcap_view_t view,
                    string note = "");
    longint unsigned time_ns = 64'(cycle) * 64'd25 / 64'd2;
    if (fd == 0) return;
    put32(32'(time_ns / 64'd1_000_000_000));
    put32(32'(time_ns % 64'd1_000_000_000));
    put32(octets.size());
    put32(octets.size());
    foreach (octets[i]) $fwrite(fd, "%c", octets[i]);
    written.push_back(octets);
    views.push_back(view);
    notes.push_back(note);
    frames++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
