// Capture files and their tshark decode

class dmp_tc_pcap;
  string path;
  int fd;
  int frames;
  dmp_tc_walk_t walks[$];
  bit whole[$];

  function new(string path);
    this.path = path;
  endfunction

  function void put32(int unsigned value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function void put16(shortint unsigned value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  // Global header with nanosecond stamps, link type Ethernet
  function bit open();
    void'($system($sformatf("mkdir -p $(dirname %s)", path)));
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      dmp_tc_report::error(0, $sformatf("pcap: cannot open %s", path));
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

  function void add(dmp_tc_octets_t octets, longint cycle);
    longint unsigned time_ns = 64'(cycle) * 64'd25 / 64'd2;
    if (fd == 0) return;
    put32(32'(time_ns / 64'd1_000_000_000));
    put32(32'(time_ns % 64'd1_000_000_000));
    put32(octets.size());
    put32(octets.size());
    foreach (octets[i]) $fwrite(fd, "%c", octets[i]);
    begin
      dmp_tc_walk_t walk = walk_frame(octets);
      int length = walk.ptp ? {octets[walk.header_offset+2], octets[walk.header_offset+3]} : 0;
      walks.push_back(walk);
      whole.push_back(walk.ptp && octets.size() >= walk.header_offset + length);
    end
    frames++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass

class dmp_tc_tshark_check;
  int errors;
  int compared;
  int cut_short;

  function void fail(string text);
    errors++;
    dmp_tc_report::error(0, {"tshark: ", text});
  endfunction

  static function void split(string line, ref string fields[$]);
    int start = 0;
    fields.delete();
    while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"))
    line = line.substr(0, line.len() - 2);
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == "\t") begin
        fields.push_back(i > start ? line.substr(start, i - 1) : "");
        start = i + 1;
      end
    end
  endfunction

  // Decimal, or hexadecimal with 0x in front
  static function longint parse_number(string text);
    longint value = 0;
    if (text.len() > 2 && text.substr(0, 1) == "0x")
      void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
    else void'($sscanf(text, "%d", value));
    return value;
  endfunction

  // messageType, domainNumber, sequenceId and correctionField of every PTP frame
  function void run(dmp_tc_pcap pcap);
    string fields_path = {pcap.path, ".fields"};
    string error_path = {pcap.path, ".stderr"};
    string line;
    string fields[$];
    int fd;
    int number;
    int status;
    pcap.close();
    $display("tshark: decoding %0d frames of %s", pcap.frames, pcap.path);
    if ($system("command -v tshark > /dev/null 2>&1") != 0) begin
      fail("tshark is not installed, so the capture cannot be checked");
      return;
    end
    status = $system(
        {
          "tshark -n -r ",
          pcap.path,
          " -T fields -E occurrence=f -e frame.number -e ptp.v2.messagetype",
          " -e ptp.v2.domainnumber -e ptp.v2.sequenceid -e ptp.v2.correction.ns",
          " -e ptp.v2.correction.subns > ",
          fields_path,
          " 2> ",
          error_path
        }
    );
    if (status != 0) begin
      fail($sformatf("tshark exited with status %0d, see %s", status, error_path));
      return;
    end
    fd = $fopen(fields_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", fields_path));
      return;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      dmp_tc_walk_t walk;
      longint value;
      real subns;
      longint ns_model;
      split(line, fields);
      if (fields.size() != 6) begin
        fail($sformatf("line cannot be parsed: %s", line));
        continue;
      end
      number++;
      if (number > pcap.walks.size()) begin
        fail("more frames decoded than written");
        break;
      end
      walk = pcap.walks[number-1];
      if (!walk.ptp) continue;

      // The dissector gives no field of a message cut short of its messageLength
      if (!pcap.whole[number-1]) begin
        cut_short++;
        continue;
      end
      compared++;
      if (fields[1] == "") begin
        fail($sformatf(
             "frame %0d: no PTP header decoded, the model has messageType %0d",
             number,
             walk.message_type
             ));
        continue;
      end
      value = parse_number(fields[1]);
      if (value != longint'(walk.message_type))
        fail($sformatf(
             "frame %0d: messageType %0d, the model has %0d", number, value, walk.message_type));
      value = parse_number(fields[2]);
      if (value != longint'(walk.domain))
        fail($sformatf("frame %0d: domainNumber %0d, the model has %0d", number, value, walk.domain
             ));
      value = parse_number(fields[3]);
      if (value != longint'(walk.sequence_id))
        fail($sformatf(
             "frame %0d: sequenceId %0d, the model has %0d", number, value, walk.sequence_id));
      value = parse_number(fields[4]);
      ns_model = longint'(walk.correction) >>> 16;
      if (value != ns_model)
        fail($sformatf("frame %0d: correction ns %0d, the model has %0d", number, value, ns_model));
      void'($sscanf(fields[5], "%f", subns));
      value = longint'(subns * 65536.0);
      if (value != longint'(walk.correction[15:0]))
        fail($sformatf(
             "frame %0d: correction subns %0d/65536, the model has %0d/65536",
             number,
             value,
             walk.correction[15:0]
             ));
    end
    $fclose(fd);
    if (number != pcap.frames)
      fail($sformatf("tshark decoded %0d frames of %0d", number, pcap.frames));
    $display(
        "tshark: %0d PTP frames of %s compared with the model, %0d differences, %0d cut short of messageLength not compared",
        compared, pcap.path, errors, cut_short);
  endfunction
endclass
