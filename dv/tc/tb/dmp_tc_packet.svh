// Frames as they travel through the testbench

class dmp_tc_packet;
  static int next_id;
  int id;
  string kind;
  dmp_tc_octets_t octets;
  int ingress_port;
  bit [NUM_PORTS:0] destinations;
  int error_beat = -1;
  bit forward_error;
  int residence = -1;

  // Receive wire and tap
  longint exact_cycle = -1;
  real not_before_ps;
  real rx_wire_ps = -1.0;
  longint rx_first_cycle = -1;
  longint rx_last_cycle = -1;
  bit stamp_seen;
  bit stamp_lost;
  longint stamp_cycle = -1;
  dmp_tc_stamp_t stamp;

  function new(string kind = "");
    this.kind = kind;
    id = next_id++;
  endfunction
endclass

// One frame on a transmit stream of the switch
class dmp_tc_tx_job;
  int id;
  dmp_tc_packet source;
  string kind;
  int egress;
  dmp_tc_octets_t octets;
  dmp_tc_sideband_t sideband;
  int tuser_beat = -1;
  longint release_cycle;
  real ingress_wire_ps = -1.0;
  longint in_first_cycle = -1;
  bit delivered;
  bit lost;

  function int beats();
    return (octets.size() + 1) / 2;
  endfunction
endclass
