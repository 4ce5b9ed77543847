`include "fb_assert.svh"

module fb_lb_tile
  import fb_pkg::*;
(
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              flush_i,
    input  logic           [       JOB_W-1:0] job_i,
    input  fb_region_cfg_t [ NUM_REGIONS-1:0] region_i,
    input  fb_tile_req_t   [TILE_LOCAL_CLIENTS-1:0] req_i,
    output logic           [TILE_LOCAL_CLIENTS-1:0] gnt_o,
    output fb_tile_rsp_t   [TILE_LOCAL_CLIENTS-1:0] rsp_o,
    input  fb_tile_fill_t                           fill_i,
    output logic                                    fill_credit_o,
    input  fb_tile_pop_t                            drain_i,
    output logic                                    drain_credit_o,
    output fb_tile_rsp_t                            drain_rsp_o,
    output logic           [       NUM_REGIONS-1:0] gather_free_o
);

  // pointers count words and reach the full region size
  localparam int unsigned PTR_W = TILE_ADDR_W + 1;
  localparam int unsigned CLIENT_W = $clog2(TILE_CLIENTS);

  logic [NUM_REGIONS-1:0][PTR_W-1:0] limit;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] head_q;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] head_d;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] tail_q;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] tail_d;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] used_q;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] used_d;
  logic [NUM_REGIONS-1:0] full;
  logic [NUM_REGIONS-1:0] empty;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] fill_next;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] head_next;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] tail_next;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] used_inc;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] used_dec;

  fb_tile_req_t [TILE_CLIENTS-1:0] client_req;
  logic [TILE_CLIENTS-1:0] client_gnt;
  logic [TILE_CLIENTS-1:0] eligible;
  logic [TILE_CLIENTS-1:0] request;
  logic [TILE_CLIENTS-1:0] grant;
  fb_region_kind_e [TILE_CLIENTS-1:0] req_kind;
  logic [TILE_CLIENTS-1:0] req_in_range;
  logic [TILE_CLIENTS-1:0] req_fill_ok;
  logic [NUM_REGIONS-1:0][PTR_W-1:0] read_bound;
  logic [TILE_CLIENTS-1:0] req_below_bound;
  logic [TILE_CLIENTS-1:0][PTR_W-1:0] req_gather_offset;
  logic [TILE_CLIENTS-1:0][PTR_W-1:0] req_gather_used;
  logic [TILE_CLIENTS-1:0][TILE_ADDR_W-1:0] req_offset;

  logic [CLIENT_W-1:0] grant_client;
  /* verilator lint_off UNUSEDSIGNAL */  // the valid bit is implied by the grant
  fb_tile_req_t grant_req;
  /* verilator lint_on UNUSEDSIGNAL */
  fb_region_kind_e grant_kind;
  logic [PTR_W-1:0] grant_limit;
  logic grant_in_range;
  logic grant_fill_ok;
  logic [PTR_W-1:0] grant_gather_offset;
  logic [PTR_W-1:0] grant_gather_used;
  logic [TILE_ADDR_W-1:0] grant_offset;
  logic [NUM_REGIONS-1:0] fill_en;
  logic [NUM_REGIONS-1:0] append_en;
  logic [NUM_REGIONS-1:0] pop_en;
  logic [NUM_REGIONS-1:0] gather_pop_en;
  logic [NUM_REGIONS-1:0] gather_free_q;

  // access stage
  logic access_d;
  logic access_q;
  logic write_d;
  logic write_q;
  logic respond_d;
  logic respond_q;
  logic error_d;
  logic error_q;
  logic [REGION_W-1:0] region_q;
  logic [TILE_ADDR_W-1:0] offset_d;
  logic [TILE_ADDR_W-1:0] offset_q;
  logic [WORD_W-1:0] wdata_q;
  logic [CLIENT_W-1:0] client_q;
  logic [TILE_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;

  // read data stage
  logic read_respond_q;
  logic read_error_q;
  logic [CLIENT_W-1:0] read_client_q;

  // response stage
  logic rsp_valid_q;
  logic rsp_error_q;
  logic [CLIENT_W-1:0] rsp_client_q;
  logic [WORD_W-1:0] rsp_rdata_q;

  // dma port queues
  logic fill_room;
  logic fill_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue keeps the valid bit of its own
  fb_tile_fill_t fill_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fill_credit_q;
  logic drain_room;
  logic drain_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue keeps the valid bit of its own
  fb_tile_pop_t drain_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drain_credit_q;
  logic drain_rsp_valid_q;

  fb_fifo #(
      .WIDTH($bits(fb_tile_fill_t)),
      .DEPTH(TILE_PORT_DEPTH)
  ) u_fill_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fill_i.valid),
      .in_data_i  (fill_i),
      .in_ready_o (fill_room),
      .out_valid_o(fill_head_valid),
      .out_data_o (fill_head),
      .out_ready_i(client_gnt[CLIENT_FILL]),
      /* verilator lint_off PINCONNECTEMPTY */  // the dma's credits track the level
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fb_fifo #(
      .WIDTH($bits(fb_tile_pop_t)),
      .DEPTH(TILE_PORT_DEPTH)
  ) u_drain_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (drain_i.valid),
      .in_data_i  (drain_i),
      .in_ready_o (drain_room),
      .out_valid_o(drain_head_valid),
      .out_data_o (drain_head),
      .out_ready_i(client_gnt[CLIENT_DRAIN]),
      /* verilator lint_off PINCONNECTEMPTY */  // the dma's credits track the level
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // arbiter clients: the local ones, then the two queue heads
  always_comb begin
    client_req = '0;
    for (int c = 0; c < TILE_LOCAL_CLIENTS; c++) begin
      client_req[c] = req_i[c];
    end
    client_req[CLIENT_FILL].valid = fill_head_valid;
    client_req[CLIENT_FILL].op = TILE_APPEND;
    client_req[CLIENT_FILL].region = fill_head.region;
    client_req[CLIENT_FILL].wdata = fill_head.wdata;
    client_req[CLIENT_FILL].job = fill_head.job;
    client_req[CLIENT_DRAIN].valid = drain_head_valid;
    client_req[CLIENT_DRAIN].op = TILE_POP;
    client_req[CLIENT_DRAIN].region = drain_head.region;
    client_req[CLIENT_DRAIN].job = drain_head.job;
  end

  // region state
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region
    assign limit[r] = {region_i[r].size, 2'b00};
    assign full[r] = used_q[r] == limit[r];
    assign empty[r] = used_q[r] == '0;

    // next values are formed per region, off the grant path
    assign fill_next[r] = head_q[r] + 1'b1;
    assign head_next[r] = (fill_next[r] == limit[r]) ? '0 : fill_next[r];
    assign tail_next[r] = (tail_q[r] + 1'b1 == limit[r]) ? '0 : tail_q[r] + 1'b1;
    assign used_inc[r] = used_q[r] + 1'b1;
    assign used_dec[r] = used_q[r] - 1'b1;

    // a read waits below the fill pointer, or in a GATHER region below the words held
    assign read_bound[r] = (region_i[r].kind == REGION_GATHER) ? used_q[r] : head_q[r];
  end

  // eligibility
  always_comb begin
    eligible = '0;
    for (int c = 0; c < TILE_CLIENTS; c++) begin
      logic [REGION_W-1:0] region;
      logic in_range;
      region = client_req[c].region;
      in_range = {1'b0, client_req[c].offset} < limit[region];

      // decoded ahead of the grant, which then only selects
      req_kind[c] = region_i[region].kind;
      req_in_range[c] = in_range;
      req_fill_ok[c] = client_req[c].job == job_i && head_q[region] != limit[region];
      req_below_bound[c] = {1'b0, client_req[c].offset} < read_bound[region];

      unique case (client_req[c].op)
        TILE_READ: begin
          if (region_i[region].kind inside {REGION_INPUT, REGION_GATHER}) begin
            eligible[c] = !in_range || req_below_bound[c];
          end else begin
            eligible[c] = 1'b1;
          end
        end
        TILE_APPEND: begin
          if (region_i[region].kind == REGION_OUTPUT) begin
            eligible[c] = !full[region];
          end else if (region_i[region].kind == REGION_GATHER) begin
            // A fill of a discarded job is granted and dropped. The job compare
            // stands alone here, to keep the pointer compare of req_fill_ok
            // off the arbiter's inputs.
            eligible[c] = !full[region] || client_req[c].job != job_i;
          end else begin
            eligible[c] = 1'b1;
          end
        end
        TILE_POP: begin
          if (region_i[region].kind == REGION_OUTPUT) begin
            eligible[c] = !empty[region];
          end else if (region_i[region].kind == REGION_GATHER) begin
            eligible[c] = !in_range || req_below_bound[c];
          end else begin
            eligible[c] = 1'b1;
          end
        end
        default: eligible[c] = 1'b1;
      endcase
    end
  end

  // A GATHER offset counts words from the region's oldest word still held.
  // The region offset and the count left after a POP are formed per client,
  // beside the eligibility compare, so the grant only selects them.
  always_comb begin
    for (int c = 0; c < TILE_CLIENTS; c++) begin
      logic [REGION_W-1:0] region;
      logic [PTR_W-1:0] sum;
      logic [PTR_W:0] over;
      region = client_req[c].region;
      sum = tail_q[region] + {1'b0, client_req[c].offset} + PTR_W'(client_req[c].op == TILE_POP);
      over = {1'b0, sum} - {1'b0, limit[region]};
      req_gather_offset[c] = over[PTR_W] ? sum : over[PTR_W-1:0];
      req_gather_used[c] = used_q[region] + ~{1'b0, client_req[c].offset};
    end
  end

  // the access offset of each client, read from its region's pointers ahead of the grant
  always_comb begin
    for (int c = 0; c < TILE_CLIENTS; c++) begin
      logic [REGION_W-1:0] region;
      region = client_req[c].region;
      unique case (client_req[c].op)
        TILE_APPEND: req_offset[c] = head_q[region][TILE_ADDR_W-1:0];
        TILE_POP: req_offset[c] = tail_q[region][TILE_ADDR_W-1:0];
        TILE_READ: begin
          req_offset[c] = (req_kind[c] == REGION_GATHER) ?
              req_gather_offset[c][TILE_ADDR_W-1:0] : client_req[c].offset;
        end
        default: req_offset[c] = client_req[c].offset;
      endcase
    end
  end

  // the flush cycle's grant is held back at the end, off the arbiter's inputs
  for (genvar c = 0; c < TILE_CLIENTS; c++) begin : gen_request
    assign request[c] = client_req[c].valid && eligible[c];
  end

  fb_rr_arb #(
      .N(TILE_CLIENTS)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (request),
      .gnt_o (grant),
      .take_i((|grant) && !flush_i)
  );

  assign client_gnt = flush_i ? '0 : grant;
  assign gnt_o = client_gnt[TILE_LOCAL_CLIENTS-1:0];

  // credits, one cycle after the grant of a queue head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_credit_q  <= 1'b0;
      drain_credit_q <= 1'b0;
    end else begin
      fill_credit_q  <= client_gnt[CLIENT_FILL];
      drain_credit_q <= client_gnt[CLIENT_DRAIN];
    end
  end

  assign fill_credit_o  = fill_credit_q;
  assign drain_credit_o = drain_credit_q;

  // granted request, an and-or of the one-hot grant
  always_comb begin
    grant_client = '0;
    grant_req = '0;
    grant_kind = REGION_OFF;
    grant_in_range = 1'b0;
    grant_fill_ok = 1'b0;
    grant_gather_offset = '0;
    grant_gather_used = '0;
    grant_offset = '0;
    for (int c = 0; c < TILE_CLIENTS; c++) begin
      if (grant[c]) begin
        grant_client = CLIENT_W'(c);
      end
      grant_req = grant_req | (client_req[c] & {$bits(fb_tile_req_t) {grant[c]}});
      grant_kind =
          fb_region_kind_e'(grant_kind | (req_kind[c] & {$bits(fb_region_kind_e) {grant[c]}}));
      grant_in_range = grant_in_range | (req_in_range[c] & grant[c]);
      grant_fill_ok = grant_fill_ok | (req_fill_ok[c] & grant[c]);
      grant_gather_offset = grant_gather_offset | (req_gather_offset[c] & {PTR_W{grant[c]}});
      grant_gather_used = grant_gather_used | (req_gather_used[c] & {PTR_W{grant[c]}});
      grant_offset = grant_offset | (req_offset[c] & {TILE_ADDR_W{grant[c]}});
    end
  end

  assign grant_limit = limit[grant_req.region];

  // pointer moves per region, decoded per client ahead of the grant
  always_comb begin
    fill_en = '0;
    append_en = '0;
    pop_en = '0;
    gather_pop_en = '0;
    for (int c = 0; c < TILE_CLIENTS; c++) begin
      logic [REGION_W-1:0] region;
      region = client_req[c].region;
      if (grant[c] && client_req[c].op == TILE_APPEND && req_kind[c] == REGION_INPUT
          && req_fill_ok[c]) begin
        fill_en[region] = 1'b1;
      end
      if (grant[c] && client_req[c].op == TILE_APPEND && req_kind[c] == REGION_OUTPUT) begin
        append_en[region] = 1'b1;
      end
      if (grant[c] && client_req[c].op == TILE_APPEND && req_kind[c] == REGION_GATHER
          && req_fill_ok[c]) begin
        append_en[region] = 1'b1;
      end
      if (grant[c] && client_req[c].op == TILE_POP && req_kind[c] == REGION_OUTPUT) begin
        pop_en[region] = 1'b1;
      end
      if (grant[c] && client_req[c].op == TILE_POP && req_kind[c] == REGION_GATHER
          && req_in_range[c]) begin
        gather_pop_en[region] = 1'b1;
      end
    end
  end

  // pointer update and access decode
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    used_d = used_q;
    access_d = 1'b0;
    write_d = 1'b0;
    respond_d = 1'b0;
    error_d = 1'b0;
    offset_d = grant_offset;

    if (|grant) begin
      unique case (grant_req.op)
        TILE_READ: begin
          respond_d = 1'b1;
          error_d   = !grant_in_range || grant_kind == REGION_OFF;
          access_d  = !error_d;
        end
        TILE_APPEND: begin
          if (grant_kind == REGION_INPUT) begin
            // fill of a discarded job: granted, then dropped
            if (grant_fill_ok) begin
              access_d = 1'b1;
              write_d  = 1'b1;
            end
          end else if (grant_kind == REGION_OUTPUT) begin
            access_d = 1'b1;
            write_d  = 1'b1;
          end else if (grant_kind == REGION_GATHER) begin
            access_d = grant_fill_ok;
            write_d  = grant_fill_ok;
          end
        end
        TILE_POP: begin
          // a GATHER pop only frees words and has no response
          if (grant_kind == REGION_OUTPUT) begin
            respond_d = 1'b1;
            access_d  = 1'b1;
          end else if (grant_kind != REGION_GATHER) begin
            respond_d = 1'b1;
            error_d   = 1'b1;
          end
        end
        TILE_WRITE: begin
          access_d = grant_in_range && grant_kind != REGION_OFF;
          write_d  = access_d;
        end
        default: ;
      endcase
    end

    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (fill_en[r]) begin
        head_d[r] = fill_next[r];
      end
      if (append_en[r]) begin
        head_d[r] = head_next[r];
        used_d[r] = used_inc[r];
      end
      if (pop_en[r]) begin
        tail_d[r] = tail_next[r];
        used_d[r] = used_dec[r];
      end
      if (gather_pop_en[r]) begin
        tail_d[r] = grant_gather_offset;
        used_d[r] = grant_gather_used;
      end
    end

    // the flush leaves every value as with no grant
    if (flush_i) begin
      head_d = '0;
      tail_d = '0;
      used_d = '0;
      access_d = 1'b0;
      write_d = 1'b0;
      respond_d = 1'b0;
      error_d = 1'b0;
      offset_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      access_q <= 1'b0;
      write_q <= 1'b0;
      respond_q <= 1'b0;
      error_q <= 1'b0;
      region_q <= '0;
      offset_q <= '0;
      client_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      used_q <= used_d;
      access_q <= access_d;
      write_q <= write_d;
      respond_q <= respond_d;
      error_q <= error_d;
      region_q <= flush_i ? '0 : grant_req.region;
      offset_q <= offset_d;
      client_q <= flush_i ? '0 : grant_client;
    end
  end

  // free events, one cycle after the pop's grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_free_q <= '0;
    end else begin
      gather_free_q <= flush_i ? '0 : gather_pop_en;
    end
  end

  assign gather_free_o = gather_free_q;

  always_ff @(posedge clk_i) begin
    if (access_d && write_d) begin
      wdata_q <= grant_req.wdata;
    end
  end

  // sram access, one cycle after the grant
  assign ram_addr = {region_i[region_q].base, 2'b00} + offset_q;

  fb_ram_tile u_ram (
      .clk_i  (clk_i),
      .en_i   (access_q),
      .we_i   (write_q),
      .addr_i (ram_addr),
      .wdata_i(wdata_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_respond_q <= 1'b0;
      read_error_q <= 1'b0;
      read_client_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_client_q <= '0;
      drain_rsp_valid_q <= 1'b0;
    end else begin
      read_respond_q <= respond_q && !flush_i;
      read_error_q <= error_q;
      read_client_q <= client_q;
      rsp_valid_q <= read_respond_q && !flush_i;
      rsp_error_q <= read_error_q;
      rsp_client_q <= read_client_q;
      // the drain's valid has a register of its own, so no decode lies on its port
      drain_rsp_valid_q <= read_respond_q && !flush_i && (read_client_q == CLIENT_W'(CLIENT_DRAIN));
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_respond_q) begin
      rsp_rdata_q <= read_error_q ? '0 : ram_rdata;
    end
  end

  // responses, three cycles after the grant
  for (genvar c = 0; c < TILE_LOCAL_CLIENTS; c++) begin : gen_rsp
    assign rsp_o[c].valid = rsp_valid_q && (rsp_client_q == CLIENT_W'(c));
    assign rsp_o[c].err   = rsp_error_q;
    assign rsp_o[c].rdata = rsp_rdata_q;
  end

  assign drain_rsp_o.valid = drain_rsp_valid_q;
  assign drain_rsp_o.err   = rsp_error_q;
  assign drain_rsp_o.rdata = rsp_rdata_q;

  // assertions
  `FB_ASSERT_ONEHOT0(grant_onehot, grant)
  `FB_ASSERT(grant_eligible, (grant & ~(request)) == '0)
  `FB_ASSERT(access_in_tile, access_q |-> !$isunknown(ram_addr))

  // the dma sends only against a credit, so its queue always has room
  `FB_ASSERT(fill_has_room, fill_i.valid |-> fill_room)
  `FB_ASSERT(drain_has_room, drain_i.valid |-> drain_room)
  `FB_ASSERT_KNOWN(port_valid_known, {fill_i.valid, drain_i.valid})
  `FB_ASSERT(flush_returns_no_credit, flush_i |=> !fill_credit_o && !drain_credit_o)
  `FB_ASSERT(fill_credit_after_grant, fill_credit_o |-> $past(client_gnt[CLIENT_FILL]))
  `FB_ASSERT(drain_credit_after_grant, drain_credit_o |-> $past(client_gnt[CLIENT_DRAIN]))
  `FB_ASSERT(flush_empties_queues, flush_i |=> !fill_head_valid && !drain_head_valid)
  `FB_ASSERT(drain_rsp_after_pop,
             drain_rsp_o.valid |-> $past(client_gnt[CLIENT_DRAIN], 3) && !$past(flush_i, 1)
                 && !$past(flush_i, 2))

  for (genvar c = 0; c < TILE_LOCAL_CLIENTS; c++) begin : gen_local_assert
    `FB_ASSERT_STABLE(req_held, req_i[c].valid, gnt_o[c] || flush_i, req_i[c])
  end

  for (genvar c = 0; c < TILE_CLIENTS; c++) begin : gen_client_assert
    `FB_ASSERT(gather_pop_held,
               grant[c] && client_req[c].op == TILE_POP && req_kind[c] == REGION_GATHER
               |-> !req_in_range[c] || {1'b0, client_req[c].offset} < used_q[client_req[c].region])
  end

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_assert
    `FB_ASSERT(used_bounded,
               used_q[r] <= limit[r] || !(region_i[r].kind inside {REGION_OUTPUT, REGION_GATHER}))
    `FB_ASSERT(fill_bounded, head_q[r] <= limit[r] || region_i[r].kind != REGION_INPUT)
  end

  `FB_ASSERT(
      fill_fits,
      (|grant) && grant_req.op == TILE_APPEND && grant_kind == REGION_INPUT && grant_req.job == job_i |-> head_q[grant_req.region] != grant_limit)

`ifdef FB_ASSERTIONS_ON
  // A map of the GATHER words filled and not yet freed, kept apart from the
  // pointers, checks every GATHER read at its grant.
  logic [TILE_WORDS-1:0] gather_held_q;
  logic gather_append;
  logic gather_read;
  logic gather_pop;
  logic [TILE_ADDR_W-1:0] grant_base;
  logic [TILE_ADDR_W-1:0] gather_append_addr;
  logic [TILE_ADDR_W-1:0] gather_read_addr;

  assign grant_base = {region_i[grant_req.region].base, 2'b00};
  assign gather_append = (|grant) && grant_req.op == TILE_APPEND && grant_kind == REGION_GATHER
      && grant_fill_ok;
  assign gather_read = (|grant) && grant_req.op == TILE_READ && grant_kind == REGION_GATHER
      && grant_in_range;
  assign gather_pop = |gather_pop_en;
  assign gather_append_addr = grant_base + head_q[grant_req.region][TILE_ADDR_W-1:0];
  assign gather_read_addr = grant_base + grant_gather_offset[TILE_ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_held_q <= '0;
    end else if (flush_i) begin
      gather_held_q <= '0;
    end else if (gather_append) begin
      gather_held_q[gather_append_addr] <= 1'b1;
    end else if (gather_pop) begin
      for (int i = 0; i < TILE_WORDS; i++) begin
        logic [PTR_W:0] word;
        word = PTR_W'(tail_q[grant_req.region]) + (PTR_W + 1)'(i);
        if (word >= {1'b0, grant_limit}) begin
          word = word - {1'b0, grant_limit};
        end
        if (i <= int'(grant_req.offset)) begin
          gather_held_q[grant_base+word[TILE_ADDR_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  `FB_ASSERT(gather_read_filled, gather_read |-> gather_held_q[gather_read_addr])
  `FB_ASSERT(gather_pop_filled,
             gather_pop |-> gather_held_q[grant_base+tail_q[grant_req.region][TILE_ADDR_W-1:0]])

  // a client that stays eligible waits at most TILE_CLIENTS - 1 cycles
  localparam int unsigned WAIT_W = $clog2(TILE_CLIENTS + 1);
  for (genvar c = 0; c < TILE_CLIENTS; c++) begin : gen_wait
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!request[c] || grant[c]) begin
        wait_q <= '0;
      end else if (wait_q != WAIT_W'(TILE_CLIENTS)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    `FB_ASSERT(bounded_wait, request[c] && !grant[c] |-> wait_q < WAIT_W'(TILE_CLIENTS - 1))
  end
`endif

endmodule
