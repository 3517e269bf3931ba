// Two-way hashed exact-match table

module dmp_match_table
  import dmp_pkg::*;
#(
    parameter int unsigned BUCKETS = NUM_BUCKETS,
    parameter int unsigned STASH_ENTRIES = STASH_DEPTH
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_units_active,
    input  logic             [SUB_W-1:0] init_units_index,
    input  dmp_token_t                   sched_table_token_s0,
    output dmp_match_token_t             table_rmw_token_s3
);

  assign table_rmw_token_s3 = '0;

endmodule
