`timescale 1ns / 1ps

module fb_ring_cov;
  import fb_pkg::*;
  import fb_tb_pkg::*;

  // an aborted job of several clusters, then the next job on the same clusters at once
  covergroup cg_ring_abort with function sample (int abort_status, int clusters, int next_status);
    option.per_instance = 1;
    abort_cp: coverpoint abort_status {
      bins watchdog = {STATUS_TIMEOUT}; bins read_error = {STATUS_READ}; bins write_error = {STATUS_WRITE};
    }
    clusters_cp: coverpoint clusters {bins several = {[2 : 4]};}
    next_cp: coverpoint next_status {bins next_ok = {STATUS_OK};}
    abort_x_next: cross abort_cp, next_cp;
  endgroup

  // fused MTTKRP jobs as the testbench ran them
  covergroup cg_mttkrp with function sample (int vtype, bit urgent, int nonzeros, int status);
    option.per_instance = 1;
    vtype_cp: coverpoint vtype {bins bf16 = {VT_BF16}; bins int16 = {VT_INT16};}
    class_cp: coverpoint urgent {bins normal = {0}; bins urgent = {1};}
    nonzeros_cp: coverpoint nonzeros {bins empty_b = {0}; bins few = {[1 : 9]}; bins many = {[10 : $]};}
    status_cp: coverpoint status {bins ok = {STATUS_OK};}
    vtype_x_class: cross vtype_cp, class_cp;
  endgroup

  cg_ring_abort ring_abort_cg = new();
  cg_mttkrp     mttkrp_cg = new();

endmodule
