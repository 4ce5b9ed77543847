`include "fb_assert.svh"

module fb_cmd_ids
  import fb_pkg::*;
(
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [      1:0] req_i,
    output logic [      1:0] gnt_o,
    output logic [JOB_W-1:0] job_o,
    input  logic             free_i,
    input  logic [JOB_W-1:0] free_job_i
);

  logic [NUM_JOBS-1:0] free_q;
  logic any_free;

  // lowest free number, urgent class first
  always_comb begin
    any_free = 1'b0;
    job_o = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (free_q[j]) begin
        any_free = 1'b1;
        job_o = JOB_W'(j);
      end
    end
    gnt_o[CLASS_URGENT] = any_free && req_i[CLASS_URGENT];
    gnt_o[CLASS_NORMAL] = any_free && req_i[CLASS_NORMAL] && !req_i[CLASS_URGENT];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if ((|gnt_o) && job_o == JOB_W'(j)) begin
          free_q[j] <= 1'b0;
        end
        if (free_i && free_job_i == JOB_W'(j)) begin
          free_q[j] <= 1'b1;
        end
      end
    end
  end

  `FB_ASSERT(free_was_taken, free_i |-> !free_q[free_job_i])
  `FB_ASSERT_ONEHOT0(one_grant, gnt_o)

endmodule
