// Own node behind the interlink, with its frames coming back around the ring

class dmp_hsr_interlink_node;
  string name;
  bit [47:0] source;
  bit [47:0] destination;
  bit [2:0] net_id;
  bit vlan_tagged;
  int payload_min;
  int payload_max;
  int link_local_percent;
  int tagged_percent;
  int corrupt_percent;
  bit goose;

  // SeqNr that the engine gives the next frame, kept from the reset value of SEQ_COUNTER
  bit [15:0] expected_seq;
  bit prp;

  // Ring copies back on B and A, in percent of frames, after a delay in cycles
  int return_percent;
  int return_min;
  int return_max;
  int return_both_percent;

  int frames;
  int returned;
  int link_local;
  int tagged_frames;
  int corrupted;

  function new(string name, bit [47:0] source);
    this.name = name;
    this.source = source;
    destination = 48'h010C_CD01_0002;
    payload_min = 40;
    payload_max = 40;
    return_min = 200;
    return_max = 8000;
    return_both_percent = 100;
  endfunction

  // Frame of the switch itself, and its ring copies when it takes a SeqNr
  function void emit(longint cycle, ref dmp_hsr_copy copies[$]);
    dmp_hsr_frame frame = new();
    dmp_hsr_copy copy;
    bit takes_seq = 1'b1;
    int delay;
    frames++;
    frame.encap = ENCAP_NONE;
    frame.source = source;
    frame.destination = destination;
    frame.vlan_tagged = vlan_tagged;
    if (goose)
      dmp_hsr_goose::fill(frame, 16'(source[15:0]), 32'd1, 32'(frames), 32'd2000, $sformatf(
                          "%s/LLN0$GO$gcb", name));
    else frame.fill($urandom_range(payload_min, payload_max), 8'(frames));

    // Link-local, already tagged or corrupted frames take no SeqNr
    if ($urandom_range(0, 99) < link_local_percent) begin
      frame.destination = 48'h0180_C200_0000 | 48'($urandom_range(0, 15));
      takes_seq = 1'b0;
      link_local++;
    end else if (!prp && $urandom_range(0, 99) < tagged_percent) begin
      frame.encap = ENCAP_HSR;
      frame.seq   = 16'($urandom);
      takes_seq   = 1'b0;
      tagged_frames++;
    end else if ($urandom_range(0, 99) < corrupt_percent) begin
      frame.mac_error = 1'b1;
      takes_seq = 1'b0;
      corrupted++;
    end
    copy = new(name, PORT_I, COPY_INTERLINK, frame, cycle);
    copies.push_back(copy);
    if (!takes_seq) return;

    // Ring copies with the SeqNr and path the switch adds
    if (!prp && $urandom_range(0, 99) < return_percent) begin
      dmp_hsr_frame ring_frame = frame.clone();
      ring_frame.encap = ENCAP_HSR;
      ring_frame.seq = expected_seq;
      ring_frame.path = {net_id, 1'b1};
      delay = $urandom_range(return_min, return_max);
      copy =
          new(name, PORT_A, COPY_OWN_RETURN, ring_frame, cycle + 2 * frame.octets().size() + delay);
      copies.push_back(copy);
      if ($urandom_range(0, 99) < return_both_percent) begin
        ring_frame = ring_frame.clone();
        ring_frame.path = {net_id, 1'b0};
        delay = $urandom_range(return_min, return_max);
        copy = new(name, PORT_B, COPY_OWN_RETURN, ring_frame,
                   cycle + 2 * frame.octets().size() + delay);
        copies.push_back(copy);
      end
      returned++;
    end
    expected_seq++;
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d frames, %0d returned, %0d link-local, %0d tagged_frames, %0d corrupted",
        name,
        frames,
        returned,
        link_local,
        tagged_frames,
        corrupted
    );
  endfunction
endclass
