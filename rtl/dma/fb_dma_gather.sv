`include "fb_assert.svh"

module fb_dma_gather
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic             [NUM_CLUSTERS-1:0]                  run_i,
    input  logic             [NUM_CLUSTERS-1:0]                  discard_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind and the row length are read here
    input  fb_stream_table_t [NUM_CLUSTERS-1:0]                  table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_valid_i,
    input  fb_gather_req_t   [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_req_i,
    output logic             [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_ready_o,
    input  logic             [DATA_STREAMS-1:0]                  idle_i,
    output logic             [DATA_STREAMS-1:0]                  row_take_o,
    output logic             [DATA_STREAMS-1:0][BEAT_ADDR_W-1:0] row_addr_o,
    output logic             [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_beats_o
);

  // stream kind and row length, kept from the table entry
  logic [DATA_STREAMS-1:0] gather_q;
  logic [DATA_STREAMS-1:0] gather_d;
  logic [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_beats_q;
  logic [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_beats_d;

  // one row held per gather input, its stream decoded on entry
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] in_valid_q;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] in_valid_d;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0][RD_STREAMS-1:0] in_stream_q;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0][RD_STREAMS-1:0] in_stream_d;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0][BEAT_ADDR_W-1:0] in_addr_q;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0][BEAT_ADDR_W-1:0] in_addr_d;
  // Ready is held inverted, so that the register's inverting output drives the cluster pin with
  // no gate behind it. The register is set in reset, when ready is low.
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] busy_q;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] busy_d;

  logic [DATA_STREAMS-1:0][NUM_GATHERS-1:0] offer;
  logic [DATA_STREAMS-1:0] pick_second;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] taken;

  // rows offered to their streams
  always_comb begin
    taken = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int r = 0; r < RD_STREAMS; r++) begin
        for (int g = 0; g < NUM_GATHERS; g++) begin
          offer[c*RD_STREAMS+r][g] = in_valid_q[c][g] && in_stream_q[c][g][r];
        end
      end
    end
    for (int s = 0; s < DATA_STREAMS; s++) begin
      // input 0 first should two inputs ever name one stream
      pick_second[s] = !offer[s][0];
      row_take_o[s] = gather_q[s] && idle_i[s] && (offer[s] != '0);
      row_addr_o[s] = in_addr_q[s/RD_STREAMS][pick_second[s]];
      row_beats_o[s] = row_beats_q[s];
      taken[s/RD_STREAMS][pick_second[s]] = taken[s/RD_STREAMS][pick_second[s]] | row_take_o[s];
    end
  end

  // input registers
  always_comb begin
    in_valid_d  = in_valid_q;
    in_stream_d = in_stream_q;
    in_addr_d   = in_addr_q;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int g = 0; g < NUM_GATHERS; g++) begin
        if (taken[c][g]) begin
          in_valid_d[c][g] = 1'b0;
        end
        if (gather_valid_i[c][g] && gather_ready_o[c][g]) begin
          in_valid_d[c][g]  = 1'b1;
          in_stream_d[c][g] = RD_STREAMS'(1) << gather_req_i[c][g].stream;
          in_addr_d[c][g]   = gather_req_i[c][g].addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
        end
        // the cluster flush drops the rows of the ended job, one taken in this cycle too
        if (discard_i[c]) begin
          in_valid_d[c][g] = 1'b0;
        end
        busy_d[c][g] = in_valid_d[c][g];
      end
    end
  end

  // stream kinds
  always_comb begin
    gather_d = gather_q;
    row_beats_d = row_beats_q;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int r = 0; r < RD_STREAMS; r++) begin
        if (table_i[c].valid && (table_i[c].index == RD_STREAM_W'(r))) begin
          gather_d[c*RD_STREAMS+r] = table_i[c].rd.kind == RD_GATHER;
          row_beats_d[c*RD_STREAMS+r] = table_i[c].rd.row_bytes[15:BEAT_OFFSET_W];
        end
        if (discard_i[c]) begin
          gather_d[c*RD_STREAMS+r] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= '0;
      row_beats_q <= '0;
      in_valid_q <= '0;
      in_stream_q <= '0;
      in_addr_q <= '0;
      busy_q <= '1;
    end else begin
      gather_q <= gather_d;
      row_beats_q <= row_beats_d;
      in_valid_q <= in_valid_d;
      in_stream_q <= in_stream_d;
      in_addr_q <= in_addr_d;
      busy_q <= busy_d;
    end
  end

  assign gather_ready_o = ~busy_q;

  `FB_ASSERT_INIT(two_gather_inputs, NUM_GATHERS == 2)

`ifdef FB_ASSERTIONS_ON
  // Streams whose entry has been loaded. A row may arrive for a stream that is still on its
  // way from the cluster, and it waits for the entry.
  logic [DATA_STREAMS-1:0] known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int r = 0; r < RD_STREAMS; r++) begin
          if (table_i[c].valid && (table_i[c].index == RD_STREAM_W'(r))) begin
            known_q[c*RD_STREAMS+r] <= 1'b1;
          end
          if (discard_i[c]) begin
            known_q[c*RD_STREAMS+r] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_cluster_check
    for (genvar g = 0; g < NUM_GATHERS; g++) begin : gen_input_check
      `FB_ASSERT(request_stable,
                 gather_valid_i[c][g] && !gather_ready_o[c][g] && !discard_i[c] |=>
                 gather_valid_i[c][g] && $stable(
                     gather_req_i[c][g]
                 ))
      `FB_ASSERT(request_of_running_job, gather_valid_i[c][g] |-> run_i[c])
      `FB_ASSERT(row_beat_aligned,
                 gather_valid_i[c][g] |-> gather_req_i[c][g].addr[BEAT_OFFSET_W-1:0] == '0)
      `FB_ASSERT(ready_means_empty, gather_ready_o[c][g] |-> !in_valid_q[c][g])
      `FB_ASSERT_ONEHOT0(stream_decoded, in_stream_q[c][g])
      `FB_ASSERT(row_for_gather_stream,
                 in_valid_q[c][g] |-> (in_stream_q[c][g] & known_q[c*RD_STREAMS+:RD_STREAMS] &
                                ~gather_q[c*RD_STREAMS+:RD_STREAMS]) == '0)
    end
  end
  for (genvar s = 0; s < DATA_STREAMS; s++) begin : gen_stream_check
    `FB_ASSERT(one_input_per_stream, !(offer[s][0] && offer[s][1]))
    `FB_ASSERT(row_after_row, row_take_o[s] |-> idle_i[s] && gather_q[s])
  end
`endif

endmodule
