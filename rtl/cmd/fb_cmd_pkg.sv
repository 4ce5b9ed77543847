package fb_cmd_pkg;

  import fb_pkg::*;

  localparam int unsigned RING_IDX_W = RING_SIZE_MAX_LOG2;
  localparam int unsigned RING_LOG2_W = 5;
  localparam int unsigned COUNT_WORDS = NUM_WRITERS * 3;
  localparam int unsigned CLUSTER_COUNT_W = CLUSTER_W + 1;
  localparam int unsigned DESC_LEN_W = 16;
  localparam int unsigned ENTRY_COUNT_W = 13;
  localparam int unsigned ENTRIES_PER_BEAT = BEAT_BYTES / DESC_ENTRY_BYTES;

  // record err_info of front-end checks
  localparam logic [31:0] DESC_ERR_LENGTH = 32'd1;
  localparam logic [31:0] DESC_ERR_MAGIC = 32'd3;
  localparam logic [31:0] DESC_ERR_CLUSTERS = 32'd4;
  localparam logic [31:0] DESC_ERR_ENTRIES = 32'd5;
  localparam logic [31:0] DESC_ERR_LOGICAL = 32'd6;
  localparam logic [31:0] FETCH_ERR_ENTRY = 32'd1;
  localparam logic [31:0] FETCH_ERR_DESC = 32'd2;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  base;
    logic [RING_LOG2_W-1:0] size_log2;
  } fb_cmd_ring_cfg_t;

  typedef struct packed {
    fb_class_e                  cls;
    logic [JOB_W-1:0]           job;
    logic [CLUSTER_W-1:0]       base;
    logic [CLUSTER_COUNT_W-1:0] count;
    logic [NUM_CLUSTERS-1:0]    mask;
    logic [31:0]                tag;
    logic [AXI_ADDR_W-1:0]      summary_addr;
  } fb_cmd_job_t;

  typedef struct packed {
    fb_status_e            status;
    logic [15:0]           unit;
    logic [31:0]           info;
    logic [AXI_ADDR_W-1:0] addr;
  } fb_cmd_err_t;

  // one ended job on its way to the completion ring
  typedef struct packed {
    fb_cmd_job_t                                    job;
    fb_cmd_err_t                                    err;
    logic                                           started;
    logic [31:0]                                    cycles;
    logic [NUM_CLUSTERS-1:0][COUNT_WORDS-1:0][31:0] counts;
  } fb_cmd_end_t;

  // a ring entry read ahead of the loader
  typedef struct packed {
    logic                  err;
    logic                  len_bad;
    logic [31:0]           tag;
    logic [AXI_ADDR_W-1:0] desc_addr;
    logic [DESC_LEN_W-1:0] desc_len;
    logic [AXI_ADDR_W-1:0] entry_addr;
  } fb_cmd_fetched_t;

  // packed descriptor entry as kept in the load buffer
  typedef struct packed {
    logic [CLUSTER_W-1:0]  cluster;
    logic [CFG_ADDR_W-1:0] addr;
    logic [31:0]           data;
  } fb_cmd_entry_t;

  typedef struct packed {
    logic             busy;
    logic             urgent;
    logic [JOB_W-1:0] job;
  } fb_cmd_cluster_status_t;

  // record err_unit of a unit in a cluster
  function automatic logic [15:0] unit_id(logic [CLUSTER_W-1:0] logical,
                                          logic [CFG_UNIT_W-1:0] unit);
    return {6'd0, logical, 2'd0, unit};
  endfunction

endpackage
