package fb_scanner_pkg;
  import fb_pkg::*;

  // an index one bit wider than a reference holds the end of a range
  localparam int unsigned INDEX_W = DATA_W + 1;

  typedef enum logic [2:0] {
    TASK_SCAN  = 3'd0,
    TASK_RANGE = 3'd1,
    TASK_EMPTY = 3'd2,
    TASK_STOP  = 3'd3,
    TASK_DONE  = 3'd4,
    TASK_VALUE = 3'd5,
    TASK_ZERO  = 3'd6
  } task_kind_e;

  typedef struct packed {
    task_kind_e        kind;
    logic [1:0]        level;
    logic              outside;
    logic [DATA_W-1:0] index;
  } task_t;

  // base is the product of the index and the level's stride, range_end the
  // base plus DIM (dense) or plus W - 1 (bitvector)
  typedef struct packed {
    task_t              work;
    logic [DATA_W-1:0]  base;
    logic [INDEX_W-1:0] range_end;
  } queued_task_t;

  // a fiber or token of the task queue, from the segment pair to the emitter
  typedef struct packed {
    task_kind_e        kind;
    logic [1:0]        level;
    logic [DATA_W-1:0] start;
    logic [DATA_W-1:0] count;
  } desc_t;

endpackage
