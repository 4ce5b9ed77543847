`timescale 1ns / 1ps

module fb_cov;
  import fb_pkg::*;
  import fb_tb_pkg::*;
  import fb_rand_pkg::*;

  // jobs as the testbench built them, with the status their record gave
  covergroup cg_job with function sample (int kernel, bit urgent, int vtype, int clusters, int status);
    option.per_instance = 1;
    kernel_cp: coverpoint kernel {
      bins inner_product = {KERNEL_INNER}; bins elementwise_add = {KERNEL_ADD}; bins elementwise_mul = {KERNEL_MUL};
      bins row_wise = {KERNEL_ROW}; bins spmm = {KERNEL_SPMM}; bins gathered_spmm = {KERNEL_GSPMM};
      bins gathered_sddmm = {KERNEL_GSDDMM}; bins mttkrp = {KERNEL_MTTKRP};
    }
    class_cp: coverpoint urgent {bins normal = {0}; bins urgent = {1};}
    vtype_cp: coverpoint vtype {bins bf16 = {VT_BF16}; bins int16 = {VT_INT16};}
    clusters_cp: coverpoint clusters {bins one = {1}; bins two = {2}; bins three = {3};}
    status_cp: coverpoint status {
      bins ok = {STATUS_OK};
      bins descriptor = {STATUS_DESCRIPTOR};
      bins fetch = {STATUS_FETCH};
      bins read = {STATUS_READ};
      bins write = {STATUS_WRITE};
      bins stream = {STATUS_STREAM};
      bins overflow = {STATUS_OVERFLOW};
      bins timeout = {STATUS_TIMEOUT};
    }
    kernel_x_class: cross kernel_cp, class_cp;
    kernel_x_vtype: cross kernel_cp, vtype_cp;
    status_x_class: cross status_cp, class_cp;
  endgroup

  // faults planted by the testbench
  covergroup cg_inject with function sample (int kind, bit decerr);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins entry_read = {INJECT_ENTRY};
      bins descriptor_read = {INJECT_DESC_READ};
      bins fill_read = {INJECT_FILL};
      bins data_write = {INJECT_WRITEBACK};
      bins summary_write = {INJECT_SUMMARY};
      bins gather_row_read = {INJECT_GATHER_ROW};
    }
    resp_cp: coverpoint decerr {bins slverr = {0}; bins decerr = {1};}
    kind_x_resp: cross kind_cp, resp_cp;
  endgroup

  covergroup cg_fault with function sample (int kind, int check);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins descriptor_check = {INJECT_DESC_CHECK};
      bins coordinate_order = {INJECT_ORDER};
      bins writer_overflow = {INJECT_OVERFLOW};
      bins hang = {INJECT_HANG};
      bins stalled_fill = {INJECT_STALL};
    }
    check_cp: coverpoint check iff (kind == INJECT_DESC_CHECK) {
      bins magic = {CHECK_MAGIC};
      bins length = {CHECK_LENGTH};
      bins entries = {CHECK_ENTRIES};
      bins clusters_zero = {CHECK_CLUSTERS_ZERO};
      bins clusters_long = {CHECK_CLUSTERS_LONG};
      bins logical_cluster = {CHECK_LOGICAL};
      bins unrouted_input = {CHECK_UNROUTED};
      bins ring_write = {CHECK_RING};
    }
  endgroup

  // an aborted job, then the next job of its class on the same cluster
  covergroup cg_abort with function sample (int kind, int next_status);
    option.per_instance = 1;
    abort_cp: coverpoint kind {
      bins watchdog = {INJECT_HANG};
      bins stalled_fill = {INJECT_STALL};
      bins read_error = {INJECT_FILL};
      bins write_error = {INJECT_WRITEBACK};
    }
    next_cp: coverpoint next_status {bins next_ok = {STATUS_OK};}
    abort_x_next: cross abort_cp, next_cp;
  endgroup

  // input arrays whose last element is the last entry of their region
  covergroup cg_region_edge with function sample (int array, bit at_edge);
    option.per_instance = 1;
    array_cp: coverpoint array {
      bins segment = {A_B_I_SEG, A_B_K_SEG, A_C_J_SEG, A_C_K_SEG};
      bins coordinate = {A_B_I_CRD, A_B_K_CRD, A_C_J_CRD, A_C_K_CRD};
      bins value = {A_B_VAL, A_C_VAL};
    }
    edge_cp: coverpoint at_edge {bins at_edge = {1};}
    array_x_edge: cross array_cp, edge_cp;
  endgroup

  // tensor features of a job
  covergroup cg_tensor with function sample (
      int density_ppm, bit skew, bit keep, int zero_operand, bit top_coords, bit subnormal
  );
    option.per_instance = 1;
    density_cp: coverpoint density_ppm {
      bins below_0p1_percent = {[0 : 999]};
      bins below_1_percent = {[1000 : 9999]};
      bins below_10_percent = {[10000 : 99999]};
      bins up_to_40_percent = {[100000 : 400000]};
    }
    skew_cp: coverpoint skew {bins skewed = {1};}
    keep_cp: coverpoint keep {bins empty_fibers_kept = {1};}
    zero_cp: coverpoint zero_operand {bins b_zero = {OPERAND_B}; bins c_zero = {OPERAND_C};}
    top_cp: coverpoint top_coords {bins coordinate_ffffffff = {1};}
    subnormal_cp: coverpoint subnormal {bins subnormal_range = {1};}
  endgroup

  // FP32 results written by float jobs
  covergroup cg_fp32_result with function sample (logic [31:0] v);
    option.per_instance = 1;
    class_cp: coverpoint v {
      bins positive_zero = {32'h0000_0000};
      bins negative_zero = {32'h8000_0000};
      bins subnormal = {[32'h0000_0001 : 32'h007F_FFFF], [32'h8000_0001 : 32'h807F_FFFF]};
      bins largest_subnormal = {32'h007F_FFFF, 32'h807F_FFFF};
      bins smallest_normal = {32'h0080_0000, 32'h8080_0000};
      bins normal = {[32'h0080_0000 : 32'h7F7F_FFFF], [32'h8080_0000 : 32'hFF7F_FFFF]};
      bins infinity = {32'h7F80_0000, 32'hFF80_0000};
      bins nan = {[32'h7F80_0001 : 32'h7FFF_FFFF], [32'hFF80_0001 : 32'hFFFF_FFFF]};
    }
  endgroup

  // memory profile, submission and reset timing
  covergroup cg_profile with function sample (int lat_min, int lat_max, bit backpressure);
    option.per_instance = 1;
    lat_min_cp: coverpoint lat_min {bins at_100 = {100}; bins above_100 = {[101 : 400]};}
    lat_max_cp: coverpoint lat_max {bins below_400 = {[100 : 399]}; bins at_400 = {400};}
    bp_cp: coverpoint backpressure {bins off = {0}; bins on = {1};}
    lat_x_bp: cross lat_min_cp, lat_max_cp;
  endgroup

  covergroup cg_submit with function sample (int batch, int gap);
    option.per_instance = 1;
    batch_cp: coverpoint batch {bins single = {1}; bins batched = {[2 : 4]};}
    gap_cp: coverpoint gap {bins back_to_back = {0}; bins short_gap = {[1 : 50]}; bins long_gap = {[51 : $]};}
    batch_x_gap: cross batch_cp, gap_cp;
  endgroup

  covergroup cg_reset with function sample (int delay, int cycles);
    option.per_instance = 1;
    delay_cp: coverpoint delay {bins early = {[0 : 500]}; bins mid_job = {[501 : $]};}
    cycles_cp: coverpoint cycles {bins one_cycle = {1}; bins short_reset = {[2 : 8]}; bins long_reset = {[9 : $]};}
  endgroup

  // bitvector levels: set bits of each mask word scanned or written, DIM of each unit, errors
  covergroup cg_bv_word with function sample (int set_bits, bit written);
    option.per_instance = 1;
    bits_cp: coverpoint set_bits {bins none = {0}; bins one = {1}; bins some = {[2 : 63]}; bins all = {64};}
    side_cp: coverpoint written {bins scanned = {0}; bins written = {1};}
    bits_x_side: cross bits_cp, side_cp;
  endgroup

  covergroup cg_bv_dim with function sample (int unsigned dim, int unit_kind);
    option.per_instance = 1;
    dim_cp: coverpoint dim {
      bins one = {1}; bins one_word = {[2 : 64]}; bins to_4096 = {[65 : 4096]}; bins to_65536 = {[4097 : 65536]};
    }
    unit_cp: coverpoint unit_kind {bins bitvector = {0}; bins bv_value = {1}; bins writer_mask = {2};}
  endgroup

  covergroup cg_bv_error with function sample (int kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins fewer_bits = {0};
      bins bit_past_dim = {1};
      bins more_bits = {2};
      bins writer_past_dim = {3};
      bins mask_overflow = {4};
      bins check20_dim = {5};
      bins check20_write_dense = {6};
    }
  endgroup

  cg_job         job_cg = new();
  cg_inject      inject_cg = new();
  cg_fault       fault_cg = new();
  cg_abort       abort_cg = new();
  cg_region_edge region_edge_cg = new();
  cg_tensor      tensor_cg = new();
  cg_fp32_result fp32_result_cg = new();
  cg_profile     profile_cg = new();
  cg_submit      submit_cg = new();
  cg_reset       reset_cg = new();
  cg_bv_word     bv_word_cg = new();
  cg_bv_dim      bv_dim_cg = new();
  cg_bv_error    bv_error_cg = new();

endmodule
