// tshark decode of a capture against the reference parser

class dmp_tshark_check;
  int errors;
  int compared;
  int skipped;
  int lines;
  int max_prints = 20;

  function void fail(string text);
    errors++;
    if (errors <= max_prints) $display("ERROR tshark: %s", text);
    else if (errors == max_prints + 1) $display("ERROR tshark: further differences not printed");
  endfunction

  // Decimal, negative decimal or 0x-prefixed hexadecimal
  static function bit parse_number(string text, output longint value);
    int start = 0;
    bit negative;
    int digit;
    value = 0;
    if (text.len() == 0) return 1'b0;
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      for (int i = 2; i < text.len(); i++) begin
        if (text[i] >= "0" && text[i] <= "9") digit = int'(text[i]) - 48;
        else if (text[i] >= "a" && text[i] <= "f") digit = int'(text[i]) - 87;
        else if (text[i] >= "A" && text[i] <= "F") digit = int'(text[i]) - 55;
        else return 1'b0;
        value = value * 16 + longint'(digit);
      end
      return 1'b1;
    end
    if (text[0] == "-") begin
      negative = 1'b1;
      start = 1;
    end
    if (start >= text.len()) return 1'b0;
    for (int i = start; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") return 1'b0;
      value = value * 10 + longint'(int'(text[i]) - 48);
    end
    if (negative) value = -value;
    return 1'b1;
  endfunction

  // Fields of one output line, split at tabs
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

  // Header Length as it stands in the frame
  static function int header_length(pcap_octets_t octets);
    int offset = 14;
    if (octets.size() >= 14 && octets[12] == 8'h81 && octets[13] == 8'h00) offset = 18;
    if (octets.size() < offset + 4) return -1;
    return int'({octets[offset+2], octets[offset+3]});
  endfunction

  function void compare(int number, string name, string text, longint expected, int bits);
    longint value;
    longint mask = (bits == 64) ? -1 : ((64'd1 << bits) - 1);
    if (!parse_number(text, value)) begin
      fail($sformatf("frame %0d: %s reads '%s', expected %0d", number, name, text, expected));
      return;
    end
    if ((value & mask) != (expected & mask))
      fail($sformatf(
           "frame %0d: %s is %0d, the model has %0d", number, name, value & mask, expected & mask));
  endfunction

  // Decode the capture and compare every frame the model parses without error
  function int run(dmp_pcap_writer pcap);
    string command;
    string output_path = {pcap.path, ".fields"};
    string error_path = {pcap.path, ".stderr"};
    string line;
    string fields[$];
    int status;
    int fd;
    int number;
    longint value;
    byte unsigned octets[];
    frame_fields_t parsed;

    // Find the tool
    pcap.close();
    $display("tshark: decoding %0d frames of %s", pcap.frames, pcap.path);
    status = $system("command -v tshark > /dev/null 2>&1");
    if (status != 0) begin
      fail("tshark is not installed, so the capture cannot be checked");
      return errors;
    end

    // Decode
    command = {
      "tshark -n -r ",
      pcap.path,
      " -T fields -E occurrence=f",
      " -e frame.number -e goose.appid -e goose.length -e goose.timeAllowedtoLive",
      " -e goose.stNum -e goose.sqNum -e goose.confRev > ",
      output_path,
      " 2> ",
      error_path
    };
    status = $system(command);
    if (status != 0) begin
      fail($sformatf("tshark exited with status %0d, see %s", status, error_path));
      return errors;
    end
    fd = $fopen(output_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", output_path));
      return errors;
    end

    // One line per frame
    while ($fgets(
        line, fd
    ) > 0) begin
      lines++;
      split(line, fields);
      if (fields.size() != 7 || !parse_number(fields[0], value)) begin
        fail($sformatf("line %0d cannot be parsed: %s", lines, line));
        continue;
      end
      number = int'(value);
      if (number < 1 || number > pcap.frames) begin
        fail($sformatf("line %0d names frame %0d of %0d", lines, number, pcap.frames));
        continue;
      end
      octets = new[pcap.written[number-1].size()];
      foreach (octets[i]) octets[i] = pcap.written[number-1][i];
      parsed = parse_frame(octets, pcap.mac_error[number-1]);
      if (parsed.reason != PARSE_OK || !pcap.ber_clean[number-1]) begin
        skipped++;
        continue;
      end
      compared++;
      compare(number, "APPID", fields[1], longint'(parsed.appid), 16);
      compare(number, "Length", fields[2], longint'(header_length(pcap.written[number-1])), 16);
      compare(number, "TAL", fields[3], longint'(parsed.tal), 32);
      compare(number, "stNum", fields[4], longint'(parsed.st_num), 32);
      compare(number, "sqNum", fields[5], longint'(parsed.sq_num), 32);
      compare(number, "confRev", fields[6], longint'(parsed.conf_rev), 32);
    end
    $fclose(fd);
    if (lines != pcap.frames) fail($sformatf("%0d lines for %0d frames", lines, pcap.frames));
    $display(
        "tshark: %0d frames compared with the model, %0d malformed or not BER-clean skipped, %0d differences",
        compared, skipped, errors);
    return errors;
  endfunction
endclass
