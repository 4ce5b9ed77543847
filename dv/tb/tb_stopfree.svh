// streams without stops: LOOKUP roots read val[0] of B and of C (v D each)

// scanners 2 and 3 as LOOKUP roots on the values of an element-wise job, writer 1 storing one
// dense value stream, its other arrays and writer 0 off
function automatic fb_job stopfree_job(string name, int slot, logic [15:0] b0, logic [15:0] c0);
  fb_job       j = new_job(name, slot, case_job(2));
  logic [31:0] lookup = 32'h1 | (SCAN_LOOKUP << 1) | (ROOT_ONCE << 4) | (1 << 7);
  j.check_scipy = 0;
  if (j.data.arr[A_B_VAL].size() == 0 || j.data.arr[A_C_VAL].size() == 0) $fatal(1, "tb_top: case job 2 has no values");
  j.data.arr[A_B_VAL][0] = 32'(b0);
  j.data.arr[A_C_VAL][0] = 32'(c0);
  j.build();
  closure_clear(j);
  j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, lookup);
  j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, lookup);
  j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_DENSE << 1) | (1 << 3));
  j.route(DST_WRITER + 3, SRC_VALUE + 0);
  for (int o = 0; o < 4; o++) j.desc.add(0, UNIT_WRSTREAM, 4 * o + 2, 0);
  j.desc.add(0, UNIT_CLUSTER, 0, 32'h2);
  return j;
endfunction

// the product of the two values, a one-element stream from the value unit to writer 1
class stopfree_scalar_test extends top_test;
  virtual task run();
    fb_job j = stopfree_job("stopfree_scalar", 0, 16'h3FC0, 16'h4040);
    j.desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(j.data.vtype) << 3) | (32'(j.data.vtype) << 5));
    j.route(DST_VALUE + 0, SRC_SCANNER + 5);
    j.route(DST_VALUE + 1, SRC_SCANNER + 7);
    submit(j);
    if (j.exp_status != STATUS_OK || j.model.count(1, ARRAY_VAL) != 1) begin
      sb.fail(j, $sformatf("model predicts %s with %0d values: %s%s", j.exp_status.name(), j.model.count(1, ARRAY_VAL),
                           j.model.res.why, j.model.res.hang_why));
    end
    collect();
    closure_sample_job(j);
  endtask
endclass

// A union of the two values as coordinates gives references of two elements and no stop
// (b0 EMPTY D and EMPTY c0 D), which the value unit takes and reports as SERR_STOP at done.
class stopfree_two_test extends top_test;
  virtual task run();
    fb_job j = stopfree_job("stopfree_two", 0, 16'h3F80, 16'h4000);
    j.desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 1) | (1 << 3) | (1 << 4));
    j.desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_ADD << 1) | (32'(j.data.vtype) << 3) | (32'(j.data.vtype) << 5));
    j.route(DST_ISECT + 0, SRC_SCANNER + 5);
    j.route(DST_ISECT + 1, SRC_SCANNER + 5);
    j.route(DST_ISECT + 2, SRC_SCANNER + 7);
    j.route(DST_ISECT + 3, SRC_SCANNER + 7);
    j.route(DST_VALUE + 0, SRC_ISECT + 1);
    j.route(DST_VALUE + 1, SRC_ISECT + 2);
    submit(j);
    if (j.exp_status != STATUS_STREAM || j.model.res.unit != UNIT_VALUE + 0) begin
      sb.fail(j, $sformatf("model predicts %s at unit %0d (%s), the case needs a stream error at value unit 0",
                           j.exp_status.name(), j.model.res.unit, j.model.res.why));
    end
    collect();
    closure_expect_serr(j, 0, UNIT_VALUE + 0, SERR_STOP);
    closure_sample_job(j);
  endtask
endclass
