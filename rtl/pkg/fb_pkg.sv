package fb_pkg;

  // block sizes
  // a layout of the DMA alone may take fewer clusters; every build of the block has four
`ifdef FB_LAYOUT_CLUSTERS
  localparam int unsigned NUM_CLUSTERS = `FB_LAYOUT_CLUSTERS;
`else
  localparam int unsigned NUM_CLUSTERS = 4;
`endif
  localparam int unsigned CLUSTER_W = 2;
  localparam int unsigned NUM_SCANNERS = 4;
  localparam int unsigned NUM_WRITERS = 2;
  localparam int unsigned NUM_ISECTS = 2;
  localparam int unsigned NUM_REPEATS = 2;
  localparam int unsigned NUM_DROPS = 1;
  localparam int unsigned NUM_VALUES = 2;
  localparam int unsigned NUM_REDUCERS = 2;
  localparam int unsigned NUM_MERGES = 1;
  localparam int unsigned NUM_TILES = 4;
  localparam int unsigned NUM_RING_LANES = 4;
  localparam int unsigned NUM_GATHERS = 2;

  // tokens
  localparam int unsigned DATA_W = 32;
  localparam int unsigned CTL_W = 3;
  localparam int unsigned TOKEN_W = DATA_W + CTL_W;
  localparam int unsigned LANE_W = TOKEN_W + 1;
  localparam int unsigned STOP_LEVELS = 4;

  typedef enum logic [CTL_W-1:0] {
    CTL_DATA  = 3'd0,
    CTL_EMPTY = 3'd1,
    CTL_DONE  = 3'd2,
    CTL_RSVD  = 3'd3,
    CTL_S0    = 3'd4,
    CTL_S1    = 3'd5,
    CTL_S2    = 3'd6,
    CTL_S3    = 3'd7
  } fb_ctl_e;

  typedef struct packed {
    fb_ctl_e           ctl;
    logic [DATA_W-1:0] data;
  } fb_token_t;

  function automatic logic fb_is_stop(fb_ctl_e ctl);
    return ctl[2];
  endfunction

  function automatic logic [1:0] fb_stop_level(fb_ctl_e ctl);
    return ctl[1:0];
  endfunction

  function automatic fb_ctl_e fb_stop(logic [1:0] level);
    return fb_ctl_e'({1'b1, level});
  endfunction

  // level-buffer tiles
  localparam int unsigned TILE_WORDS = 4096;
  localparam int unsigned TILE_ADDR_W = 12;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned LINE_WORDS = 4;
  localparam int unsigned NUM_REGIONS = 8;
  localparam int unsigned REGION_W = 3;
  localparam int unsigned TILE_SEL_W = 2;
  // region base and size count lines of four words
  localparam int unsigned LINE_ADDR_W = 10;
  localparam int unsigned LINE_SIZE_W = 11;
  localparam int unsigned TILE_CLIENTS = 9;

  typedef enum logic [2:0] {
    REGION_OFF    = 3'd0,
    REGION_INPUT  = 3'd1,
    REGION_OUTPUT = 3'd2,
    REGION_GATHER = 3'd3,
    REGION_SPILL  = 3'd4
  } fb_region_kind_e;

  typedef enum logic [1:0] {
    TILE_READ   = 2'd0,
    TILE_APPEND = 2'd1,
    TILE_POP    = 2'd2,
    TILE_WRITE  = 2'd3
  } fb_tile_op_e;

  // tile client numbers, also the arbiter's reset order
  localparam int unsigned CLIENT_SCANNER0 = 0;
  localparam int unsigned CLIENT_WRITER0 = 4;
  localparam int unsigned CLIENT_MERGE = 6;
  localparam int unsigned CLIENT_FILL = 7;
  localparam int unsigned CLIENT_DRAIN = 8;

  // job numbers
  localparam int unsigned JOB_W = 4;
  localparam int unsigned NUM_JOBS = 1 << JOB_W;

  typedef struct packed {
    logic                   valid;
    fb_tile_op_e            op;
    logic [REGION_W-1:0]    region;
    logic [TILE_ADDR_W-1:0] offset;
    logic [WORD_W-1:0]      wdata;
    logic [JOB_W-1:0]       job;
  } fb_tile_req_t;

  typedef struct packed {
    logic              valid;
    logic              err;
    logic [WORD_W-1:0] rdata;
  } fb_tile_rsp_t;

  // dma ports of a tile: queued in the tile against credits held by the dma
  localparam int unsigned TILE_LOCAL_CLIENTS = CLIENT_FILL;
  localparam int unsigned TILE_PORT_DEPTH = 4;
  localparam int unsigned TILE_CREDIT_W = $clog2(TILE_PORT_DEPTH + 1);

  typedef struct packed {
    logic                valid;
    logic [REGION_W-1:0] region;
    logic [WORD_W-1:0]   wdata;
    logic [JOB_W-1:0]    job;
  } fb_tile_fill_t;

  typedef struct packed {
    logic                valid;
    logic [REGION_W-1:0] region;
    logic [JOB_W-1:0]    job;
  } fb_tile_pop_t;

  typedef struct packed {
    fb_region_kind_e        kind;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_SIZE_W-1:0] size;
  } fb_region_cfg_t;

  // packed as in the location registers: tile in [1:0], region in [4:2]
  typedef struct packed {
    logic [REGION_W-1:0]   region;
    logic [TILE_SEL_W-1:0] tile;
  } fb_array_loc_t;

  // values
  typedef enum logic [1:0] {
    VT_BF16  = 2'd0,
    VT_INT16 = 2'd1,
    VT_FP32  = 2'd2,
    VT_INT32 = 2'd3
  } fb_vtype_e;

  localparam logic [31:0] FP32_CANON_NAN = 32'h7FC0_0000;

  typedef enum logic [1:0] {
    OP_MUL = 2'd0,
    OP_ADD = 2'd1,
    OP_MAX = 2'd2,
    OP_MIN = 2'd3
  } fb_alu_op_e;

  // unit configuration
  typedef enum logic [2:0] {
    SCAN_COMPRESSED = 3'd0,
    SCAN_DENSE      = 3'd1,
    SCAN_CMP_VALUE  = 3'd2,
    SCAN_DENSE_VAL  = 3'd3,
    SCAN_LOOKUP     = 3'd4,
    SCAN_GATHER     = 3'd5,
    SCAN_BITVECTOR  = 3'd6,
    SCAN_BV_VALUE   = 3'd7
  } fb_scan_mode_e;

  typedef enum logic [1:0] {
    ROOT_OFF       = 2'd0,
    ROOT_ONCE      = 2'd1,
    ROOT_PER_TOKEN = 2'd2
  } fb_root_mode_e;

  typedef struct packed {
    logic          enable;
    fb_scan_mode_e mode;
    fb_root_mode_e root;
    logic          out0_en;
    logic          out1_en;
    logic          val_wide;
    fb_array_loc_t seg;
    fb_array_loc_t crd;
    fb_array_loc_t val;
    logic [31:0]   dim;
  } fb_scanner_cfg_t;

  typedef enum logic [1:0] {
    WRITE_CRD      = 2'd0,
    WRITE_CRD_VAL  = 2'd1,
    WRITE_DENSE    = 2'd2
  } fb_write_mode_e;

  typedef struct packed {
    logic           enable;
    fb_write_mode_e mode;
    logic           val_wide;
    logic           mask;
    fb_array_loc_t  seg;
    fb_array_loc_t  crd;
    fb_array_loc_t  val;
    logic [31:0]    seg_cap;
    logic [31:0]    crd_cap;
    logic [31:0]    val_cap;
    logic [31:0]    dim;
  } fb_writer_cfg_t;

  // bitvector levels
  localparam int unsigned BV_WORD_BITS = 64;
  localparam int unsigned BV_DIM_MAX = 65536;
  localparam int unsigned BV_ENTRIES_PER_WORD = 2;

  typedef struct packed {
    logic enable;
    logic union_mode;
    logic crd_en;
    logic ref0_en;
    logic ref1_en;
  } fb_isect_cfg_t;

  typedef struct packed {
    logic enable;
  } fb_repeat_cfg_t;

  typedef struct packed {
    logic enable;
    logic outer_en;
    logic inner_en;
  } fb_drop_cfg_t;

  typedef struct packed {
    logic       enable;
    fb_alu_op_e op;
    fb_vtype_e  a_type;
    fb_vtype_e  b_type;
  } fb_value_cfg_t;

  typedef struct packed {
    logic       enable;
    fb_alu_op_e op;
    logic       int_mode;
    logic       empty_zero;
  } fb_reducer_cfg_t;

  typedef enum logic {
    MERGE_SORTED = 1'b0,
    MERGE_DENSE  = 1'b1
  } fb_merge_mode_e;

  typedef struct packed {
    logic           enable;
    fb_merge_mode_e mode;
    logic           int_mode;
    logic [10:0]    columns;
    logic           crd_en;
    logic           val_en;
    fb_array_loc_t  spill;
  } fb_merge_cfg_t;

  // merge-accumulator
  localparam int unsigned MERGE_LEAVES = 8;
  localparam int unsigned MERGE_LEAF_W = 3;
  localparam int unsigned MERGE_BANK_WORDS = 512;
  localparam int unsigned MERGE_ADDR_W = 9;
  // element counts of a bank, 0 to 512
  localparam int unsigned MERGE_COUNT_W = MERGE_ADDR_W + 1;
  localparam int unsigned MERGE_COLUMNS_MAX = 1024;
  localparam int unsigned MERGE_COLUMN_W = 10;

  // an element of a leaf or node stream; last marks the end of a pass
  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] crd;
    logic [DATA_W-1:0] val;
  } fb_merge_elem_t;

  typedef enum logic [1:0] {
    MERGE_IN_ELEM = 2'd0,
    MERGE_IN_STOP = 2'd1,
    MERGE_IN_DONE = 2'd2
  } fb_merge_in_e;

  // a decoded input pair
  typedef struct packed {
    fb_merge_in_e      kind;
    logic [1:0]        level;
    logic [DATA_W-1:0] crd;
    logic [DATA_W-1:0] val;
  } fb_merge_in_t;

  // a closed pass, as the leaf fetcher needs it
  typedef struct packed {
    logic                                         bank;
    logic                                         spill_in;
    logic [MERGE_LEAF_W:0]                        bank_leaves;
    logic [MERGE_LEAVES-1:0][MERGE_COUNT_W-1:0]   leaf_end;
  } fb_merge_pass_t;

  typedef enum logic [1:0] {
    SEQ_FINAL = 2'd0,
    SEQ_SPILL = 2'd1,
    SEQ_STOP  = 2'd2,
    SEQ_DONE  = 2'd3
  } fb_merge_seq_e;

  // output order of passes and stops
  typedef struct packed {
    fb_merge_seq_e kind;
    logic [1:0]    level;
    logic          spill_in;
  } fb_merge_seq_t;

  typedef struct packed {
    fb_token_t crd;
    fb_token_t val;
  } fb_token_pair_t;

  // crossbar
  localparam int unsigned XBAR_SRCS = 32;
  localparam int unsigned XBAR_DSTS = 40;
  localparam int unsigned XBAR_SEL_W = 6;
  localparam logic [XBAR_SEL_W-1:0] XBAR_NONE = 6'h3F;

  // sources
  localparam int unsigned SRC_SCANNER = 0;   // 2 per scanner: crd, ref or val
  localparam int unsigned SRC_ISECT = 8;     // 3 per unit: crd, ref0, ref1
  localparam int unsigned SRC_REPEAT = 14;
  localparam int unsigned SRC_DROP = 16;     // outer, inner
  localparam int unsigned SRC_VALUE = 18;
  localparam int unsigned SRC_REDUCER = 20;
  localparam int unsigned SRC_MERGE = 22;    // crd, val
  localparam int unsigned SRC_RING = 24;     // 8 eject lanes

  // destinations
  localparam int unsigned DST_SCANNER = 0;
  localparam int unsigned DST_WRITER = 4;    // 2 per writer: crd, val
  localparam int unsigned DST_ISECT = 8;     // 4 per unit: crd0, ref0, crd1, ref1
  localparam int unsigned DST_REPEAT = 16;   // 2 per unit: ref, repeat signal
  localparam int unsigned DST_DROP = 20;     // outer, inner
  localparam int unsigned DST_VALUE = 22;    // 2 per unit: a, b
  localparam int unsigned DST_REDUCER = 26;
  localparam int unsigned DST_MERGE = 28;    // crd, val
  localparam int unsigned DST_RING = 30;     // 8 inject lanes
  localparam int unsigned DST_GATHER = 38;   // 2 DMA gather inputs

  localparam int unsigned IN_FIFO_DEPTH = 4;
  localparam int unsigned MERGE_CRD_FIFO_DEPTH = 16;  // holds the lead of the row-wise value branch
  localparam int unsigned LEAD_FIFO_DEPTH = 16;  // inputs that hold a fork's run-ahead

  // ring: lanes 0 to 3 run up, 4 to 7 down
  localparam int unsigned RING_LANES = 2 * NUM_RING_LANES;
  localparam int unsigned RING_STAGE_DEPTH = 2;

  typedef enum logic [1:0] {
    LANE_OFF    = 2'd0,
    LANE_PASS   = 2'd1,
    LANE_EJECT  = 2'd2,
    LANE_INJECT = 2'd3
  } fb_lane_mode_e;

  // shadow lane modes, and whether the link to the next higher cluster lies in the job's run
  typedef struct packed {
    logic                           link_up;
    fb_lane_mode_e [RING_LANES-1:0] lane;
  } fb_ring_shadow_t;

  // fiber DMA
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned NUM_TAGS = 64;
  localparam int unsigned CLASS_TAG_CAP = 56;
  localparam int unsigned ENTRY_TAGS = 4;
  localparam int unsigned STREAM_TAG_CAP = 16;
  localparam int unsigned BURST_BEATS = 8;
  localparam int unsigned BURST_BYTES = 256;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned ROB_BEATS = NUM_TAGS * BURST_BEATS;
  localparam int unsigned RD_STREAMS = 16;
  localparam int unsigned WR_STREAMS = 8;
  localparam int unsigned MAX_WR_OUTSTANDING = 2;

  typedef enum logic [1:0] {
    RD_OFF    = 2'd0,
    RD_FILL   = 2'd1,
    RD_GATHER = 2'd2
  } fb_rd_kind_e;

  localparam int unsigned RD_STREAM_W = $clog2(RD_STREAMS);

  // a gather row handed from a cluster's gather front end to the DMA
  typedef struct packed {
    logic [RD_STREAM_W-1:0] stream;
    logic [AXI_ADDR_W-1:0]  addr;
  } fb_gather_req_t;

  typedef struct packed {
    fb_rd_kind_e           kind;
    fb_array_loc_t         dst;
    logic [AXI_ADDR_W-1:0] addr;
    logic [31:0]           len;
    logic [7:0]            gather_src;
    logic [15:0]           row_bytes;
    logic [31:0]           stride;
  } fb_rd_stream_cfg_t;

  typedef enum logic [1:0] {
    ARRAY_SEG = 2'd0,
    ARRAY_CRD = 2'd1,
    ARRAY_VAL = 2'd2
  } fb_array_e;

  typedef struct packed {
    logic                  enable;
    fb_array_loc_t         src;
    logic [1:0]            writer;
    fb_array_e             array;
    logic [AXI_ADDR_W-1:0] addr;
  } fb_wr_stream_cfg_t;

  // per writer and array, what the write-back and the summary need
  typedef struct packed {
    logic        final_count;
    logic [31:0] elements;
    logic [2:0]  elem_bytes;
  } fb_array_count_t;

  // read stream fields that the DMA loads at job start
  typedef struct packed {
    fb_rd_kind_e           kind;
    fb_array_loc_t         dst;
    logic [AXI_ADDR_W-1:0] addr;
    logic [31:0]           len;
    logic [15:0]           row_bytes;
  } fb_rd_table_t;

  // entry s of a cluster's stream tables on its table port
  typedef struct packed {
    logic                   valid;
    logic [RD_STREAM_W-1:0] index;
    fb_rd_table_t           rd;
    logic                   wr_valid;
    fb_wr_stream_cfg_t      wr;
  } fb_stream_table_t;

  typedef enum logic {
    CLASS_NORMAL = 1'b0,
    CLASS_URGENT = 1'b1
  } fb_class_e;

  // command processor to DMA, ring entry and descriptor reads
  typedef struct packed {
    logic                  valid;
    logic                  entry;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            beats;
  } fb_cmd_rd_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  entry;
    logic                  last;
    logic                  err;
    logic [AXI_DATA_W-1:0] data;
  } fb_cmd_rd_beat_t;

  // summary and completion record writes, one beat each
  typedef struct packed {
    logic                  valid;
    fb_class_e             cls;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } fb_cmd_wr_req_t;

  typedef struct packed {
    logic      valid;
    fb_class_e cls;
    logic      err;
  } fb_cmd_wr_rsp_t;

  typedef struct packed {
    logic                  valid;
    logic [JOB_W-1:0]      job;
    fb_class_e             cls;
    logic [NUM_CLUSTERS-1:0] clusters;
  } fb_job_start_t;

  typedef enum logic [1:0] {
    DMA_ERR_READ  = 2'd0,
    DMA_ERR_WRITE = 2'd1,
    DMA_ERR_OVERFLOW = 2'd2
  } fb_dma_err_e;

  typedef struct packed {
    logic                  valid;
    logic [JOB_W-1:0]      job;
    fb_dma_err_e           kind;
    logic [AXI_ADDR_W-1:0] addr;
  } fb_dma_err_t;

  // configuration space of one cluster
  localparam int unsigned CFG_UNIT_W = 6;
  localparam int unsigned CFG_REG_W = 10;
  localparam int unsigned CFG_ADDR_W = CFG_UNIT_W + CFG_REG_W;

  localparam logic [CFG_UNIT_W-1:0] UNIT_SCANNER = 6'd0;
  localparam logic [CFG_UNIT_W-1:0] UNIT_WRITER = 6'd4;
  localparam logic [CFG_UNIT_W-1:0] UNIT_ISECT = 6'd6;
  localparam logic [CFG_UNIT_W-1:0] UNIT_REPEAT = 6'd8;
  localparam logic [CFG_UNIT_W-1:0] UNIT_DROP = 6'd10;
  localparam logic [CFG_UNIT_W-1:0] UNIT_VALUE = 6'd11;
  localparam logic [CFG_UNIT_W-1:0] UNIT_REDUCER = 6'd13;
  localparam logic [CFG_UNIT_W-1:0] UNIT_MERGE = 6'd15;
  localparam logic [CFG_UNIT_W-1:0] UNIT_XBAR = 6'd16;
  localparam logic [CFG_UNIT_W-1:0] UNIT_TILE = 6'd17;
  localparam logic [CFG_UNIT_W-1:0] UNIT_RDSTREAM = 6'd21;
  localparam logic [CFG_UNIT_W-1:0] UNIT_WRSTREAM = 6'd22;
  localparam logic [CFG_UNIT_W-1:0] UNIT_RING = 6'd23;
  localparam logic [CFG_UNIT_W-1:0] UNIT_CLUSTER = 6'd24;
  localparam int unsigned NUM_CFG_UNITS = 25;

  // registers per unit
  localparam int unsigned SCAN_REG_CTRL = 0;
  localparam int unsigned SCAN_REG_SEG = 1;
  localparam int unsigned SCAN_REG_CRD = 2;
  localparam int unsigned SCAN_REG_VAL = 3;
  localparam int unsigned SCAN_REG_DIM = 4;

  localparam int unsigned WRITER_REG_CTRL = 0;
  localparam int unsigned WRITER_REG_SEG = 1;
  localparam int unsigned WRITER_REG_CRD = 2;
  localparam int unsigned WRITER_REG_VAL = 3;
  localparam int unsigned WRITER_REG_SEG_CAP = 4;
  localparam int unsigned WRITER_REG_CRD_CAP = 5;
  localparam int unsigned WRITER_REG_VAL_CAP = 6;
  localparam int unsigned WRITER_REG_DIM = 7;

  localparam int unsigned TILE_REG_PER_REGION = 2;
  localparam int unsigned RDSTREAM_REG_PER_STREAM = 8;
  localparam int unsigned WRSTREAM_REG_PER_STREAM = 4;

  typedef struct packed {
    logic                  valid;
    logic [CFG_ADDR_W-1:0] addr;
    logic [31:0]           data;
  } fb_cfg_wr_t;

  typedef struct packed {
    logic [NUM_WRITERS-1:0] writer_sink;
    logic                   gather_sink;
  } fb_cluster_cfg_t;

  // cycles from the last write or clear of a shadow copy until its checks are final
  localparam int unsigned SHADOW_CHECK_CYCLES = 42;

  // cycles from the command processor's registers to the units of a cluster
  localparam int unsigned CTL_LATENCY = 2;
  // cycles from a cluster or DMA condition to the command processor's logic
  localparam int unsigned STATUS_LATENCY = 2;

  // job status and errors
  typedef enum logic [3:0] {
    STATUS_OK         = 4'd0,
    STATUS_DESCRIPTOR = 4'd1,
    STATUS_FETCH      = 4'd2,
    STATUS_READ       = 4'd3,
    STATUS_WRITE      = 4'd4,
    STATUS_STREAM     = 4'd5,
    STATUS_OVERFLOW   = 4'd6,
    STATUS_TIMEOUT    = 4'd7
  } fb_status_e;

  typedef enum logic [2:0] {
    SERR_NONE     = 3'd0,
    SERR_RESERVED = 3'd1,
    SERR_STOP     = 3'd2,
    SERR_REGION   = 3'd3,
    SERR_ORDER    = 3'd4,
    SERR_TYPE     = 3'd5,
    SERR_OVERFLOW = 3'd6,
    SERR_PAIR     = 3'd7
  } fb_stream_err_e;

  typedef struct packed {
    logic           valid;
    fb_stream_err_e code;
  } fb_unit_err_t;

  typedef struct packed {
    logic                  valid;
    fb_status_e            status;
    logic [CFG_UNIT_W-1:0] unit;
    logic [31:0]           info;
  } fb_cluster_err_t;

  // software-visible layouts
  localparam int unsigned RING_ENTRY_BYTES = 32;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned DESC_HEADER_BYTES = 32;
  localparam int unsigned DESC_ENTRY_BYTES = 8;
  localparam int unsigned MAX_DESC_ENTRIES = 4096;
  localparam logic [15:0] DESC_MAGIC = 16'hFB5A;

  typedef struct packed {
    logic [95:0]  reserved;
    logic [31:0]  user;
    logic [31:0]  tag;
    logic [31:0]  desc_len;
    logic [31:0]  desc_addr_hi;
    logic [31:0]  desc_addr_lo;
  } fb_ring_entry_t;

  typedef struct packed {
    logic [127:0] reserved;
    logic [31:0]  summary_addr_hi;
    logic [31:0]  summary_addr_lo;
    logic [31:0]  entries;
    logic [15:0]  magic;
    logic [3:0]   flags;
    logic [1:0]   vtype;
    logic [6:0]   reserved0;
    logic [2:0]   clusters;
  } fb_desc_header_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  cluster;
    logic [13:0] reserved;
    logic [CFG_ADDR_W-1:0] addr;
  } fb_desc_entry_t;

  typedef struct packed {
    logic [63:0] reserved;
    logic [31:0] cycles;
    logic [31:0] err_info;
    logic [31:0] err_addr_hi;
    logic [31:0] err_addr_lo;
    logic [15:0] err_unit;
    logic [3:0]  job;
    logic [2:0]  reserved0;
    fb_class_e   cls;
    logic [3:0]  reserved1;
    fb_status_e  status;
    logic [31:0] tag;
  } fb_record_t;

  // register map, byte offsets
  localparam int unsigned REG_ADDR_W = 16;
  localparam logic [REG_ADDR_W-1:0] REG_ID              = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_CAPABILITY      = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_CONTROL         = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS          = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_INT_STATUS      = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_INT_ENABLE      = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_URGENT_CLUSTERS = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_WDOG_LIMIT      = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_FATAL_ADDR_LO   = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_FATAL_ADDR_HI   = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_CYCLES          = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REG_NQ_BASE_LO      = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_NQ_BASE_HI      = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_NQ_SIZE         = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] REG_NQ_HEAD         = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] REG_NQ_TAIL         = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_UQ_BASE_LO      = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_UQ_BASE_HI      = 16'h0064;
  localparam logic [REG_ADDR_W-1:0] REG_UQ_SIZE         = 16'h0068;
  localparam logic [REG_ADDR_W-1:0] REG_UQ_HEAD         = 16'h006C;
  localparam logic [REG_ADDR_W-1:0] REG_UQ_TAIL         = 16'h0070;
  localparam logic [REG_ADDR_W-1:0] REG_CQ_BASE_LO      = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] REG_CQ_BASE_HI      = 16'h0084;
  localparam logic [REG_ADDR_W-1:0] REG_CQ_SIZE         = 16'h0088;
  localparam logic [REG_ADDR_W-1:0] REG_CQ_HEAD         = 16'h008C;
  localparam logic [REG_ADDR_W-1:0] REG_CQ_TAIL         = 16'h0090;
  localparam logic [REG_ADDR_W-1:0] REG_CLUSTER_STATUS  = 16'h00C0;

  localparam logic [31:0] ID_VALUE = 32'hFB5A_0101;

  localparam int unsigned INT_NORMAL_DONE = 0;
  localparam int unsigned INT_URGENT_DONE = 1;
  localparam int unsigned INT_JOB_ERROR = 2;
  localparam int unsigned INT_FATAL = 3;
  localparam int unsigned INT_BITS = 4;

  localparam logic [NUM_CLUSTERS-1:0] URGENT_CLUSTERS_RESET = NUM_CLUSTERS'(1) << (NUM_CLUSTERS - 1);
  localparam logic [31:0] WDOG_LIMIT_RESET = 32'd1_000_000;
  localparam int unsigned RING_SIZE_MAX_LOG2 = 16;

endpackage
