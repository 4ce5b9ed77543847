/* verilator lint_off UNUSEDPARAM */  // each submodule uses its own share of these
package fb_dma_pkg;

  import fb_pkg::*;

  // read tags and streams
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned TAG_COUNT_W = $clog2(NUM_TAGS + 1);
  localparam int unsigned DATA_STREAMS = NUM_CLUSTERS * RD_STREAMS;
  localparam int unsigned CMD_STREAM = DATA_STREAMS;
  localparam int unsigned NUM_STREAMS = DATA_STREAMS + 2;
  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS);
  localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_TAG_CAP + 1);
  // urgent beats that may leave the reorder buffer in a row past a waiting normal beat
  localparam int unsigned URGENT_RUN_MAX = 15;
  localparam int unsigned URGENT_RUN_W = $clog2(URGENT_RUN_MAX + 1);

  // beats and addresses
  localparam int unsigned BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_OFFSET_W;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BEAT_INDEX_W = $clog2(BURST_BEATS);
  localparam int unsigned READ_BEATS_W = 28;
  // gather row length field of the read stream table, in beats
  localparam int unsigned ROW_BEATS_W = 16 - BEAT_OFFSET_W;
  localparam int unsigned WRITE_BEATS_W = 30;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned BURST_WORDS = BURST_BEATS * WORDS_PER_BEAT;
  localparam int unsigned BURST_WORD_W = $clog2(BURST_WORDS + 1);

  // delivery destinations: one fill queue per tile, then the two command classes
  localparam int unsigned FILL_DESTS = NUM_CLUSTERS * NUM_TILES;
  localparam int unsigned CMD_DEST = FILL_DESTS;
  localparam int unsigned NUM_DESTS = FILL_DESTS + 2;
  localparam int unsigned DEST_W = $clog2(NUM_DESTS);
  localparam int unsigned FILL_DEPTH = 2;
  localparam int unsigned CREDIT_W = $clog2(FILL_DEPTH + 1);

  // write streams
  localparam int unsigned WR_ALL_STREAMS = NUM_CLUSTERS * WR_STREAMS;
  localparam int unsigned WR_STREAM_W = $clog2(WR_ALL_STREAMS);
  // bursts per class waiting for write responses, one beat a cycle up to about 470 cycles
  localparam int unsigned B_QUEUE_DEPTH = 64;
  localparam int unsigned B_PTR_W = $clog2(B_QUEUE_DEPTH);
  localparam int unsigned B_COUNT_W = $clog2(2 * B_QUEUE_DEPTH + 1);
  // burst addresses of both classes, read only for an error response
  localparam int unsigned B_ADDR_WORDS = 2 * B_QUEUE_DEPTH;
  localparam int unsigned B_ADDR_RAM_W = $clog2(B_ADDR_WORDS);

  // write drain: one engine per tile, staging buffers of eight beats per class
  localparam int unsigned DRAIN_ENGINES = FILL_DESTS;
  localparam int unsigned ENGINE_W = $clog2(DRAIN_ENGINES);
  localparam int unsigned DRAIN_QUEUE = 2;
  localparam int unsigned DRAIN_BEATS = 3;
  localparam int unsigned DRAIN_QUIET_CYCLES = 4;
  localparam int unsigned STAGE_BUFFERS = 16;
  localparam int unsigned STAGE_BUFFER_W = $clog2(STAGE_BUFFERS);
  localparam int unsigned STAGE_WORDS = 2 * STAGE_BUFFERS * BURST_BEATS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);
  localparam int unsigned W_QUEUE_DEPTH = 3;

  typedef enum logic [2:0] {
    BUFFER_FREE    = 3'd0,
    BUFFER_FILL    = 3'd1,
    BUFFER_STAGED  = 3'd2,
    BUFFER_ISSUED  = 3'd3,
    BUFFER_DROPPED = 3'd4
  } fb_dma_buffer_e;

  // a read burst handed to the tag table when its address is granted
  typedef struct packed {
    logic                   valid;
    logic [TAG_W-1:0]       tag;
    logic [STREAM_W-1:0]    stream;
    logic                   command;
    logic                   entry;
    logic [DEST_W-1:0]      dest;
    logic [REGION_W-1:0]    region;
    logic [JOB_W-1:0]       job;
    fb_class_e              cls;
    logic [BURST_W-1:0]     beats;
    logic                   last;
    logic [BEAT_ADDR_W-1:0] addr;
  } fb_dma_alloc_t;

  // the head beat chosen for delivery
  typedef struct packed {
    logic [BEAT_INDEX_W-1:0] beat;
    logic [DEST_W-1:0]       dest;
    logic [REGION_W-1:0]     region;
    logic [JOB_W-1:0]        job;
    logic                    entry;
    logic                    last;
    logic                    err;
  } fb_dma_deliver_t;

  // a beat on its way out of the reorder buffer
  typedef struct packed {
    logic                valid;
    logic [DEST_W-1:0]   dest;
    logic [REGION_W-1:0] region;
    logic [JOB_W-1:0]    job;
    logic                entry;
    logic                last;
    logic                err;
  } fb_dma_beat_t;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [REGION_W-1:0] region;
    logic [AXI_DATA_W-1:0] data;
  } fb_dma_fill_entry_t;

  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic [TAG_W-1:0]    tag;
  } fb_dma_retire_t;

  typedef struct packed {
    logic      valid;
    fb_class_e cls;
    logic      entry;
  } fb_dma_free_t;

  // a write burst picked from a write stream
  typedef struct packed {
    logic                    valid;
    logic [ENGINE_W-1:0]     engine;
    logic [REGION_W-1:0]     region;
    logic [JOB_W-1:0]        job;
    logic [BEAT_ADDR_W-1:0]  addr;
    logic [BURST_W-1:0]      beats;
    logic [BURST_WORD_W-1:0] words;
    logic [AXI_STRB_W-1:0]   strb_last;
  } fb_dma_wr_burst_t;

  // a burst queued at a drain engine
  typedef struct packed {
    fb_class_e                 cls;
    logic [STAGE_BUFFER_W-1:0] buffer;
    logic [REGION_W-1:0]       region;
    logic [JOB_W-1:0]          job;
    logic [BURST_WORD_W-1:0]   words;
  } fb_dma_drain_entry_t;

  // an assembled beat on its way into the staging RAM
  typedef struct packed {
    fb_class_e                 cls;
    logic [STAGE_BUFFER_W-1:0] buffer;
    logic [BEAT_INDEX_W-1:0]   beat;
    logic                      last;
    logic [JOB_W-1:0]          job;
    logic [AXI_DATA_W-1:0]     data;
  } fb_dma_stage_beat_t;

  // a staged burst waiting for its address
  typedef struct packed {
    logic                   valid;
    logic [JOB_W-1:0]       job;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_W-1:0]     beats;
  } fb_dma_staged_t;

  // order of write bursts on W, one entry per issued address
  typedef struct packed {
    logic                      command;
    fb_class_e                 cls;
    logic [STAGE_BUFFER_W-1:0] buffer;
    logic [BURST_W-1:0]        beats;
    logic [JOB_W-1:0]          job;
  } fb_dma_w_entry_t;

  // a W beat between the staging RAM and the W register
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic                  command;
    logic [JOB_W-1:0]      job;
  } fb_dma_w_beat_t;

  // write response bookkeeping per class, in address order
  typedef struct packed {
    logic             command;
    logic [JOB_W-1:0] job;
  } fb_dma_b_entry_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
