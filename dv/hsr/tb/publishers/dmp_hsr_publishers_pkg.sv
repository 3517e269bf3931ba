// HSR ring and PRP node models

package dmp_hsr_publishers_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;

  `include "dmp_hsr_frame.svh"
  `include "dmp_hsr_copy.svh"
  `include "dmp_hsr_ied_traffic.svh"
  `include "dmp_hsr_ring_node.svh"
  `include "dmp_hsr_interlink_node.svh"
  `include "dmp_hsr_prp_node.svh"

  // SeqNr with the given upper six bits whose key {source, SeqNr} falls in bucket
  function automatic bit [15:0] dmp_hsr_seq_in_bucket(bit [47:0] source, bit [5:0] upper,
                                                      bit [BUCKET_W-1:0] bucket);
    bit [BUCKET_W-1:0] tag_hash = dmp_hsr_tag_hash({source, upper});
    return {upper, tag_hash ^ bucket};
  endfunction

endpackage
