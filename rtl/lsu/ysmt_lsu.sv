// Yola-SMT load-store unit

`include "ysmt_assert.svh"

module ysmt_lsu
  import ysmt_lsu_pkg::*;
#(
  parameter paddr_t MemBase = DefaultMemBase,
  parameter paddr_t MemLimit = DefaultMemLimit
) (
  input logic clk_i,
  input logic rst_ni,

  // Core side
  input  lsu_dispatch_t                  dispatch_i,
  input  lsu_load_req_t                  load_i,
  input  lsu_store_req_t                 store_i,
  input  lsu_commit_t                    commit_i,
  input  lsu_flush_t   [NumThreads-1:0] flush_i,
  output lsu_release_t [NumThreads-1:0] release_o,
  output lsu_status_t                    load_status_o,
  output lsu_cpl_t                       load_cpl_o,
  output lsu_cpl_t                       late_cpl_o,
  output lsu_cpl_t                       store_cpl_o,
  output logic                           slot_req_o,
  output thread_mask_t                   careful_o,
  output thread_mask_t                   write_error_o,

  // Data cache side
  output dc_read_req_t   dc_read_o,
  input  dc_read_resp_t  dc_read_i,
  output dc_write_req_t  dc_write_o,
  input  dc_write_resp_t dc_write_i,
  input  dc_line_t       dc_fill_i,
  input  dc_line_t       dc_inval_i
);

endmodule
