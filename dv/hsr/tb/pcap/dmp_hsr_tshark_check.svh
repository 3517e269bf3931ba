// tshark decode of a capture against the reference model

class dmp_hsr_tshark_check;
  int errors;
  int compared_hsr;
  int compared_prp;
  int compared_plain;
  int skipped;
  int lines;
  int max_prints = 20;

  // Size verdicts of the dissectors by frame, 1 correct, 0 wrong
  int hsr_size_ok[int];
  int prp_size_ok[int];

  function void fail(string text);
    errors++;
    if (errors <= max_prints) $display("ERROR tshark: %s", text);
    else if (errors == max_prints + 1) $display("ERROR tshark: further differences not printed");
  endfunction

  // Decimal or 0x-prefixed hexadecimal, empty gives no value
  static function bit parse_number(string text, output longint value);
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
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") return 1'b0;
      value = value * 10 + longint'(int'(text[i]) - 48);
    end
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

  function void compare(int number, string name, string text, longint expected);
    longint value;
    if (!parse_number(text, value))
      fail($sformatf("frame %0d: %s reads '%s', the model has %0d", number, name, text, expected));
    else if (value != expected)
      fail($sformatf("frame %0d: %s is %0d, the model has %0d", number, name, value, expected));
  endfunction

  function void compare_size_check(int number, string name, int checks[int], bit good);
    if (!checks.exists(number))
      fail($sformatf("frame %0d: tshark gives no %s LSDU size check", number, name));
    else if (checks[number] != int'(good))
      fail($sformatf(
           "frame %0d: tshark finds the %s LSDU size %s, the model %s",
           number,
           name,
           checks[number] ? "correct" : "wrong",
           good ? "good" : "bad"
           ));
  endfunction

  // Run tshark into a file and report a failure
  function bit decode(string command, string what, string error_path);
    int status = $system(command);
    if (status != 0) begin
      fail($sformatf("tshark %s exited with status %0d, see %s", what, status, error_path));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Read the size checks that the dissectors print in the detail view
  function void read_size_checks(string path);
    string line;
    string fields[$];
    longint number;
    int fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      split(line, fields);
      if (fields.size() != 3 || !parse_number(fields[0], number)) begin
        fail($sformatf("size check line cannot be parsed: %s", line));
        continue;
      end
      if (fields[1] == "hsr") hsr_size_ok[int'(number)] = fields[2] == "correct";
      else prp_size_ok[int'(number)] = fields[2] == "correct";
    end
    $fclose(fd);
  endfunction

  // Decode the capture and compare every frame with the model view
  function int run(dmp_hsr_pcap_writer pcap);
    string fields_path = {pcap.path, ".fields"};
    string checks_path = {pcap.path, ".sizes"};
    string error_path = {pcap.path, ".stderr"};
    string options = " -n -o prp.enable:TRUE -r ";
    string line;
    string fields[$];
    int fd;
    longint value;
    int number;
    dmp_hsr_pcap_view_t view;

    // Find the tool
    pcap.close();
    $display("tshark: decoding %0d frames of %s", pcap.frames, pcap.path);
    if ($system("command -v tshark > /dev/null 2>&1") != 0) begin
      fail("tshark is not installed, so the capture cannot be checked");
      return errors;
    end

    // Decode the tag and trailer fields, then the size checks of the detail view
    if (!decode(
            {
              "tshark",
              options,
              pcap.path,
              " -T fields -E occurrence=f -e frame.number",
              " -e hsr.sequence_nr -e hsr.path -e hsr.lsdu_size",
              " -e prp.trailer.prp_sequence_nr -e prp.trailer.prp_lan -e prp.trailer.prp_size > ",
              fields_path,
              " 2> ",
              error_path
            },
            "fields",
            error_path
        ))
      return errors;
    if (!decode(
            {
              "set -o pipefail; tshark",
              options,
              pcap.path,
              " -V 2> ",
              error_path,
              " | awk '/^Frame [0-9]+:/ { n = $2; sub(\":\", \"\", n) }",
              " /= LSDU size: .*[[](correct|WRONG)/ { print n \"\\thsr\\t\" ($0 ~ /correct/ ? \"correct\" : \"wrong\") }",
              " /^ +LSDU size: .*[[](correct|WRONG)/ { print n \"\\tprp\\t\" ($0 ~ /correct/ ? \"correct\" : \"wrong\") }' > ",
              checks_path
            },
            "detail",
            error_path
        ))
      return errors;
    read_size_checks(checks_path);

    fd = $fopen(fields_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", fields_path));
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
      view = pcap.views[number-1];
      case (view.encap)

        // Tag fields, or none where the frame ends inside the SeqNr
        ENCAP_HSR: begin
          if (!view.complete) begin
            if (fields[1] != "")
              fail($sformatf(
                   "frame %0d ends inside its tag, but tshark reads SeqNr %s", number, fields[1]));
          end else begin
            compare(number, "HSR SeqNr", fields[1], longint'(view.seq));
            compare(number, "HSR path", fields[2], longint'(view.path));
            compare(number, "HSR LSDU size", fields[3], longint'(view.lsdu_size));
            compare_size_check(number, "HSR", hsr_size_ok, view.good);
          end
          compared_hsr++;
        end

        // Trailer fields, where the payload has a length that tshark can follow
        ENCAP_PRP: begin
          if (!view.length_known) begin
            skipped++;
            continue;
          end
          compare(number, "PRP SeqNr", fields[4], longint'(view.seq));
          compare(number, "PRP LanId", fields[5], longint'(view.path));
          compare(number, "PRP LSDU size", fields[6], longint'(view.lsdu_size));
          compare_size_check(number, "PRP", prp_size_ok, view.good);
          compared_prp++;
        end

        // Neither a tag nor a good trailer
        default: begin
          if (fields[1] != "" || fields[3] != "")
            fail($sformatf("frame %0d has no HSR tag for the model, tshark reads one", number));
          if (fields[4] != "" && prp_size_ok.exists(number) && prp_size_ok[number] == 1)
            fail($sformatf("frame %0d has no good trailer for the model, tshark finds one", number
                 ));
          compared_plain++;
        end
      endcase
    end
    $fclose(fd);
    if (lines != pcap.frames) fail($sformatf("%0d lines for %0d frames", lines, pcap.frames));
    $display(
        "tshark: %0d HSR, %0d PRP and %0d plain frames compared with the model, %0d skipped, %0d differences",
        compared_hsr, compared_prp, compared_plain, skipped, errors);
    return errors;
  endfunction
endclass
