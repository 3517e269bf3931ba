// Corrector unit testbench frames

package dmp_tc_corrector_tb_pkg;

  import dmp_tc_pkg::*;
  import dmp_tc_model_pkg::*;

  // One frame on the corrector's input, with what the bench saw of it
  class dmp_tc_unit_frame;
    int                               id;
    dmp_tc_octets_t                   octets;
    dmp_tc_sideband_t                 sideband;
    int                               user_beat            = -1;
    int                               gap_before;
    int                               gap_percent;
    int                               gap_longest          = 3;
    bit                               fragment;
    string                            label;

    // Configuration to apply in the cycle a beat is first offered
    int                               apply_at_beat        = -1;
    dmp_tc_config_t                   settings_to_apply;
    logic             [LATENCY_W-1:0] tx_latency_to_apply;
    logic             [LATENCY_W-1:0] link_delay_to_apply;

    // Filled in when the first beat is accepted
    longint                           first_accepted       = -1;
    dmp_tc_config_t                   settings;
    logic             [LATENCY_W-1:0] tx_latency;
    logic             [LATENCY_W-1:0] link_delay;
    int                               cf_first_beat        = -1;
    int                               cf_last_beat         = -1;

    function int beats();
      return (octets.size() + 1) / 2;
    endfunction

    // Beats that carry correctionField octets, by the frame walk
    function void find_correction();
      dmp_tc_walk_t walk;
      walk = walk_frame(octets);
      cf_first_beat = -1;
      cf_last_beat = -1;
      if (walk.ethertype == ETHERTYPE_PTP && octets.size() > walk.correction_offset) begin
        cf_first_beat = walk.correction_offset / 2;
        cf_last_beat  = (walk.correction_offset + 7) / 2;
      end
    endfunction
  endclass

endpackage
