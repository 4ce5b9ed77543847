#ifndef FB_REGS_H
#define FB_REGS_H

#include <stdint.h>

/* register offsets */
#define FB_REG_ID              0x000u
#define FB_REG_CAPABILITY      0x004u
#define FB_REG_CONTROL         0x008u
#define FB_REG_STATUS          0x00Cu
#define FB_REG_INT_STATUS      0x010u
#define FB_REG_INT_ENABLE      0x014u
#define FB_REG_URGENT_CLUSTERS 0x018u
#define FB_REG_WDOG_LIMIT      0x01Cu
#define FB_REG_FATAL_ADDR_LO   0x020u
#define FB_REG_FATAL_ADDR_HI   0x024u
#define FB_REG_CYCLES          0x028u
#define FB_REG_NQ_BASE_LO      0x040u
#define FB_REG_NQ_BASE_HI      0x044u
#define FB_REG_NQ_SIZE         0x048u
#define FB_REG_NQ_HEAD         0x04Cu
#define FB_REG_NQ_TAIL         0x050u
#define FB_REG_UQ_BASE_LO      0x060u
#define FB_REG_UQ_BASE_HI      0x064u
#define FB_REG_UQ_SIZE         0x068u
#define FB_REG_UQ_HEAD         0x06Cu
#define FB_REG_UQ_TAIL         0x070u
#define FB_REG_CQ_BASE_LO      0x080u
#define FB_REG_CQ_BASE_HI      0x084u
#define FB_REG_CQ_SIZE         0x088u
#define FB_REG_CQ_HEAD         0x08Cu
#define FB_REG_CQ_TAIL         0x090u
#define FB_REG_CLUSTER_STATUS(c) (0x0C0u + 4u * (uint32_t)(c))

/* reset values */
#define FB_ID_VALUE               0xFB5A0101u
#define FB_URGENT_CLUSTERS_RESET  0x8u
#define FB_WDOG_LIMIT_RESET       1000000u

/* ID */
#define FB_ID_MINOR_SHIFT 0
#define FB_ID_MINOR_MASK  0x000000FFu
#define FB_ID_MAJOR_SHIFT 8
#define FB_ID_MAJOR_MASK  0x0000FF00u
#define FB_ID_BLOCK_SHIFT 16
#define FB_ID_BLOCK_MASK  0xFFFF0000u

/* CAPABILITY */
#define FB_CAP_CLUSTERS_SHIFT 0
#define FB_CAP_CLUSTERS_MASK  0x0000000Fu
#define FB_CAP_TILES_SHIFT    4
#define FB_CAP_TILES_MASK     0x000000F0u
#define FB_CAP_TAGS_SHIFT     8
#define FB_CAP_TAGS_MASK      0x0000FF00u

/* CONTROL */
#define FB_CONTROL_ENABLE 0x1u

/* STATUS */
#define FB_STATUS_REG_FATAL       0x1u
#define FB_STATUS_REG_NORMAL_BUSY 0x2u
#define FB_STATUS_REG_URGENT_BUSY 0x4u

/* INT_STATUS and INT_ENABLE */
#define FB_INT_NORMAL_DONE 0x1u
#define FB_INT_URGENT_DONE 0x2u
#define FB_INT_JOB_ERROR   0x4u
#define FB_INT_FATAL       0x8u
#define FB_INT_ALL         0xFu

/* rings */
#define FB_RING_SIZE_MASK     0x1Fu
#define FB_RING_SIZE_MAX_LOG2 16u
#define FB_RING_INDEX_MASK    0xFFFFu
#define FB_RING_BASE_LO_MASK  0xFFFFFFE0u
#define FB_ADDR_HI_MASK       0x0000FFFFu

/* CLUSTER_STATUS */
#define FB_CLUSTER_BUSY      0x1u
#define FB_CLUSTER_URGENT    0x2u
#define FB_CLUSTER_JOB_SHIFT 4
#define FB_CLUSTER_JOB_MASK  0xF0u

/* block sizes */
#define FB_NUM_CLUSTERS     4u
#define FB_NUM_TILES        4u
#define FB_NUM_REGIONS      8u
#define FB_TILE_LINES       1024u
#define FB_LINE_BYTES       32u
#define FB_RD_STREAMS       16u
#define FB_WR_STREAMS       8u
#define FB_MAX_DESC_ENTRIES 4096u

/* ring entry */
typedef struct {
  uint32_t desc_addr_lo;
  uint32_t desc_addr_hi;
  uint32_t desc_len;
  uint32_t tag;
  uint32_t user;
  uint32_t reserved[3];
} fb_ring_entry_t;

/* descriptor header */
typedef struct {
  uint32_t word0;
  uint32_t entries;
  uint32_t summary_addr_lo;
  uint32_t summary_addr_hi;
  uint32_t reserved[4];
} fb_desc_header_t;

#define FB_DESC_MAGIC            0xFB5Au
#define FB_DESC_CLUSTERS_SHIFT   0
#define FB_DESC_CLUSTERS_MASK    0x00000007u
#define FB_DESC_VTYPE_SHIFT      10
#define FB_DESC_VTYPE_MASK       0x00000C00u
#define FB_DESC_FLAGS_SHIFT      12
#define FB_DESC_FLAGS_MASK       0x0000F000u
#define FB_DESC_MAGIC_SHIFT      16
#define FB_DESC_MAGIC_MASK       0xFFFF0000u
#define FB_DESC_WORD0(clusters, vtype) \
  (((uint32_t)FB_DESC_MAGIC << FB_DESC_MAGIC_SHIFT) | \
   (((uint32_t)(vtype) << FB_DESC_VTYPE_SHIFT) & FB_DESC_VTYPE_MASK) | \
   ((uint32_t)(clusters) & FB_DESC_CLUSTERS_MASK))
#define FB_DESC_LEN(entries) (32u + 8u * (uint32_t)(entries))

/* descriptor entry */
typedef struct {
  uint32_t word0;
  uint32_t data;
} fb_desc_entry_t;

#define FB_ENTRY_ADDR_MASK     0x0000FFFFu
#define FB_ENTRY_CLUSTER_SHIFT 30
#define FB_ENTRY_CLUSTER_MASK  0xC0000000u
#define FB_ENTRY_WORD0(cluster, cfg_addr) \
  (((uint32_t)(cluster) << FB_ENTRY_CLUSTER_SHIFT) | ((uint32_t)(cfg_addr) & FB_ENTRY_ADDR_MASK))

/* summary, one per logical cluster: count[3 * writer + array] */
typedef struct {
  uint32_t count[6];
  uint32_t reserved[2];
} fb_summary_t;

#define FB_SUMMARY_INDEX(writer, array) (3u * (uint32_t)(writer) + (uint32_t)(array))

/* completion record */
typedef struct {
  uint32_t tag;
  uint32_t word1;
  uint32_t err_addr_lo;
  uint32_t err_addr_hi;
  uint32_t err_info;
  uint32_t cycles;
  uint32_t reserved[2];
} fb_record_t;

#define FB_RECORD_STATUS_MASK     0x0000000Fu
#define FB_RECORD_CLASS_SHIFT     8
#define FB_RECORD_CLASS_MASK      0x00000100u
#define FB_RECORD_JOB_SHIFT       12
#define FB_RECORD_JOB_MASK        0x0000F000u
#define FB_RECORD_ERR_UNIT_SHIFT  16
#define FB_RECORD_ERR_UNIT_MASK   0xFFFF0000u
#define FB_ERR_UNIT_ID_MASK       0x003Fu
#define FB_ERR_UNIT_CLUSTER_SHIFT 8
#define FB_ERR_UNIT_CLUSTER_MASK  0x0300u
#define FB_ERR_INFO_SERR_MASK     0x7u

/* job status */
#define FB_STATUS_OK         0u
#define FB_STATUS_DESCRIPTOR 1u
#define FB_STATUS_FETCH      2u
#define FB_STATUS_READ       3u
#define FB_STATUS_WRITE      4u
#define FB_STATUS_STREAM     5u
#define FB_STATUS_OVERFLOW   6u
#define FB_STATUS_TIMEOUT    7u

/* stream errors */
#define FB_SERR_NONE     0u
#define FB_SERR_RESERVED 1u
#define FB_SERR_STOP     2u
#define FB_SERR_REGION   3u
#define FB_SERR_ORDER    4u
#define FB_SERR_TYPE     5u
#define FB_SERR_OVERFLOW 6u
#define FB_SERR_PAIR     7u

/* configuration check codes, err_info[31:24] of STATUS_DESCRIPTOR */
#define FB_ERR_INFO_CHECK_SHIFT   24
#define FB_CHECK_ADDRESS          1u
#define FB_CHECK_REGION_PAST_TILE 2u
#define FB_CHECK_REGION_OVERLAP   3u
#define FB_CHECK_INPUT_UNROUTED   4u
#define FB_CHECK_OUTPUT_UNROUTED  5u
#define FB_CHECK_ROUTE            6u
#define FB_CHECK_FILL_LENGTH      7u
#define FB_CHECK_FILL_REGION      8u
#define FB_CHECK_WRITE_REGION     9u
#define FB_CHECK_NOT_BUILT        10u
#define FB_CHECK_ENCODING         11u
#define FB_CHECK_OUTPUT_REGION    12u
#define FB_CHECK_MERGE            13u
#define FB_CHECK_RING             14u
#define FB_CHECK_SCANNER_REGION   15u
#define FB_CHECK_WRITE_SOURCE     16u
#define FB_CHECK_WRITE_SHARED     17u
#define FB_CHECK_ARRAY_SHARED     18u
#define FB_CHECK_WRITE_DRAIN      19u
#define FB_CHECK_BITVECTOR        20u

/* classes */
#define FB_CLASS_NORMAL 0u
#define FB_CLASS_URGENT 1u

/* token control codes */
#define FB_CTL_DATA  0u
#define FB_CTL_EMPTY 1u
#define FB_CTL_DONE  2u
#define FB_CTL_S0    4u
#define FB_CTL_S1    5u
#define FB_CTL_S2    6u
#define FB_CTL_S3    7u

/* value types */
#define FB_VT_BF16  0u
#define FB_VT_INT16 1u
#define FB_VT_FP32  2u
#define FB_VT_INT32 3u

/* arrays */
#define FB_ARRAY_SEG 0u
#define FB_ARRAY_CRD 1u
#define FB_ARRAY_VAL 2u

/* configuration address {unit[5:0], register[9:0]} */
#define FB_CFG_ADDR(unit, reg) ((((uint32_t)(unit) & 0x3Fu) << 10) | ((uint32_t)(reg) & 0x3FFu))

/* configuration units */
#define FB_UNIT_SCANNER(u)  (0u + (uint32_t)(u))
#define FB_UNIT_WRITER(u)   (4u + (uint32_t)(u))
#define FB_UNIT_ISECT(u)    (6u + (uint32_t)(u))
#define FB_UNIT_REPEAT(u)   (8u + (uint32_t)(u))
#define FB_UNIT_DROP        10u
#define FB_UNIT_VALUE(u)    (11u + (uint32_t)(u))
#define FB_UNIT_REDUCER(u)  (13u + (uint32_t)(u))
#define FB_UNIT_MERGE       15u
#define FB_UNIT_XBAR        16u
#define FB_UNIT_TILE(t)     (17u + (uint32_t)(t))
#define FB_UNIT_RDSTREAM    21u
#define FB_UNIT_WRSTREAM    22u
#define FB_UNIT_RING        23u
#define FB_UNIT_CLUSTER     24u

/* array location {tile, region} */
#define FB_LOC(tile, region) ((((uint32_t)(region) & 0x7u) << 2) | ((uint32_t)(tile) & 0x3u))

/* scanner */
#define FB_SCAN_REG_CTRL 0u
#define FB_SCAN_REG_SEG  1u
#define FB_SCAN_REG_CRD  2u
#define FB_SCAN_REG_VAL  3u
#define FB_SCAN_REG_DIM  4u

#define FB_SCAN_ENABLE     0x1u
#define FB_SCAN_MODE_SHIFT 1
#define FB_SCAN_MODE_MASK  0x0Eu
#define FB_SCAN_ROOT_SHIFT 4
#define FB_SCAN_ROOT_MASK  0x30u
#define FB_SCAN_OUT0_EN    0x40u
#define FB_SCAN_OUT1_EN    0x80u
#define FB_SCAN_VAL_WIDE   0x100u

#define FB_SCAN_COMPRESSED 0u
#define FB_SCAN_DENSE      1u
#define FB_SCAN_CMP_VALUE  2u
#define FB_SCAN_DENSE_VAL  3u
#define FB_SCAN_LOOKUP     4u
#define FB_SCAN_GATHER     5u
#define FB_SCAN_BITVECTOR  6u
#define FB_SCAN_BV_VALUE   7u

#define FB_ROOT_OFF       0u
#define FB_ROOT_ONCE      1u
#define FB_ROOT_PER_TOKEN 2u

/* writer */
#define FB_WRITER_REG_CTRL    0u
#define FB_WRITER_REG_SEG     1u
#define FB_WRITER_REG_CRD     2u
#define FB_WRITER_REG_VAL     3u
#define FB_WRITER_REG_SEG_CAP 4u
#define FB_WRITER_REG_CRD_CAP 5u
#define FB_WRITER_REG_VAL_CAP 6u
#define FB_WRITER_REG_DIM     7u

#define FB_WRITER_ENABLE     0x1u
#define FB_WRITER_MODE_SHIFT 1
#define FB_WRITER_MODE_MASK  0x6u
#define FB_WRITER_VAL_WIDE   0x8u
#define FB_WRITER_MASK       0x10u

#define FB_WRITE_CRD     0u
#define FB_WRITE_CRD_VAL 1u
#define FB_WRITE_DENSE   2u

/* bitvector levels */
#define FB_BV_WORD_BITS        64u
#define FB_BV_DIM_MAX          65536u
#define FB_BV_ENTRIES_PER_WORD 2u
#define FB_BV_WORDS(dim)       (((uint32_t)(dim) + 63u) / 64u)

/* intersect/union */
#define FB_ISECT_ENABLE  0x1u
#define FB_ISECT_UNION   0x2u
#define FB_ISECT_CRD_EN  0x4u
#define FB_ISECT_REF0_EN 0x8u
#define FB_ISECT_REF1_EN 0x10u

/* repeater */
#define FB_REPEAT_ENABLE 0x1u

/* dropper */
#define FB_DROP_ENABLE   0x1u
#define FB_DROP_OUTER_EN 0x2u
#define FB_DROP_INNER_EN 0x4u

/* value unit */
#define FB_VALUE_ENABLE       0x1u
#define FB_VALUE_OP_SHIFT     1
#define FB_VALUE_OP_MASK      0x6u
#define FB_VALUE_A_TYPE_SHIFT 3
#define FB_VALUE_A_TYPE_MASK  0x18u
#define FB_VALUE_B_TYPE_SHIFT 5
#define FB_VALUE_B_TYPE_MASK  0x60u

#define FB_OP_MUL 0u
#define FB_OP_ADD 1u
#define FB_OP_MAX 2u
#define FB_OP_MIN 3u

/* reducer */
#define FB_REDUCER_ENABLE     0x1u
#define FB_REDUCER_OP_SHIFT   1
#define FB_REDUCER_OP_MASK    0x6u
#define FB_REDUCER_INT        0x8u
#define FB_REDUCER_EMPTY_ZERO 0x10u

/* merge-accumulator */
#define FB_MERGE_REG_CTRL      0u
#define FB_MERGE_REG_SPILL     1u
#define FB_MERGE_ENABLE        0x1u
#define FB_MERGE_DENSE         0x2u
#define FB_MERGE_INT           0x4u
#define FB_MERGE_COLUMNS_SHIFT 3
#define FB_MERGE_COLUMNS_MASK  0x3FF8u
#define FB_MERGE_CRD_EN        0x4000u
#define FB_MERGE_VAL_EN        0x8000u

/* crossbar: register d holds the source of destination d */
#define FB_XBAR_NONE 0x3Fu

#define FB_SRC_SCANNER_CRD(u) (0u + 2u * (uint32_t)(u))
#define FB_SRC_SCANNER_OUT1(u) (1u + 2u * (uint32_t)(u))
#define FB_SRC_ISECT_CRD(u)   (8u + 3u * (uint32_t)(u))
#define FB_SRC_ISECT_REF0(u)  (9u + 3u * (uint32_t)(u))
#define FB_SRC_ISECT_REF1(u)  (10u + 3u * (uint32_t)(u))
#define FB_SRC_REPEAT(u)      (14u + (uint32_t)(u))
#define FB_SRC_DROP_OUTER     16u
#define FB_SRC_DROP_INNER     17u
#define FB_SRC_VALUE(u)       (18u + (uint32_t)(u))
#define FB_SRC_REDUCER(u)     (20u + (uint32_t)(u))
#define FB_SRC_MERGE_CRD      22u
#define FB_SRC_MERGE_VAL      23u
#define FB_SRC_RING(lane)     (24u + (uint32_t)(lane))

#define FB_DST_SCANNER(u)       (0u + (uint32_t)(u))
#define FB_DST_WRITER_CRD(w)    (4u + 2u * (uint32_t)(w))
#define FB_DST_WRITER_VAL(w)    (5u + 2u * (uint32_t)(w))
#define FB_DST_ISECT_CRD0(u)    (8u + 4u * (uint32_t)(u))
#define FB_DST_ISECT_REF0(u)    (9u + 4u * (uint32_t)(u))
#define FB_DST_ISECT_CRD1(u)    (10u + 4u * (uint32_t)(u))
#define FB_DST_ISECT_REF1(u)    (11u + 4u * (uint32_t)(u))
#define FB_DST_REPEAT_REF(u)    (16u + 2u * (uint32_t)(u))
#define FB_DST_REPEAT_SIGNAL(u) (17u + 2u * (uint32_t)(u))
#define FB_DST_DROP_OUTER       20u
#define FB_DST_DROP_INNER       21u
#define FB_DST_VALUE_A(u)       (22u + 2u * (uint32_t)(u))
#define FB_DST_VALUE_B(u)       (23u + 2u * (uint32_t)(u))
#define FB_DST_REDUCER(u)       (26u + (uint32_t)(u))
#define FB_DST_MERGE_CRD        28u
#define FB_DST_MERGE_VAL        29u
#define FB_DST_RING(lane)       (30u + (uint32_t)(lane))
#define FB_DST_GATHER(g)        (38u + (uint32_t)(g))
#define FB_XBAR_DSTS            40u

/* tile regions: base and size count 32-byte lines */
#define FB_TILE_REG_BASE(r)    (2u * (uint32_t)(r))
#define FB_TILE_REG_KIND_SIZE(r) (2u * (uint32_t)(r) + 1u)
#define FB_REGION_BASE_MASK    0x3FFu
#define FB_REGION_SIZE_MASK    0x7FFu
#define FB_REGION_KIND_SHIFT   16
#define FB_REGION_KIND_MASK    0x70000u
#define FB_REGION_KIND_SIZE(kind, size) \
  ((((uint32_t)(kind) << FB_REGION_KIND_SHIFT) & FB_REGION_KIND_MASK) | \
   ((uint32_t)(size) & FB_REGION_SIZE_MASK))

#define FB_REGION_OFF    0u
#define FB_REGION_INPUT  1u
#define FB_REGION_OUTPUT 2u
#define FB_REGION_GATHER 3u
#define FB_REGION_SPILL  4u

/* read streams */
#define FB_RD_REG(s, n)       (8u * (uint32_t)(s) + (uint32_t)(n))
#define FB_RD_ADDR_LO         0u
#define FB_RD_ADDR_HI         1u
#define FB_RD_LEN             2u
#define FB_RD_DEST            3u
#define FB_RD_GATHER_SRC      4u
#define FB_RD_ROW_BYTES       5u
#define FB_RD_STRIDE          6u
#define FB_RD_KIND_MASK       0x3u
#define FB_RD_TILE_SHIFT      2
#define FB_RD_TILE_MASK       0xCu
#define FB_RD_REGION_SHIFT    4
#define FB_RD_REGION_MASK     0x70u
#define FB_RD_DEST_WORD(kind, tile, region) \
  (((uint32_t)(kind) & FB_RD_KIND_MASK) | \
   (((uint32_t)(tile) << FB_RD_TILE_SHIFT) & FB_RD_TILE_MASK) | \
   (((uint32_t)(region) << FB_RD_REGION_SHIFT) & FB_RD_REGION_MASK))

#define FB_RD_OFF    0u
#define FB_RD_FILL   1u
#define FB_RD_GATHER 2u

/* write streams */
#define FB_WR_REG(s, n)       (4u * (uint32_t)(s) + (uint32_t)(n))
#define FB_WR_ADDR_LO         0u
#define FB_WR_ADDR_HI         1u
#define FB_WR_SOURCE          2u
#define FB_WR_ENABLE          0x1u
#define FB_WR_WRITER_SHIFT    1
#define FB_WR_WRITER_MASK     0x2u
#define FB_WR_ARRAY_SHIFT     2
#define FB_WR_ARRAY_MASK      0xCu
#define FB_WR_TILE_SHIFT      4
#define FB_WR_TILE_MASK       0x30u
#define FB_WR_REGION_SHIFT    6
#define FB_WR_REGION_MASK     0x1C0u
#define FB_WR_SOURCE_WORD(writer, array, tile, region) \
  (FB_WR_ENABLE | \
   (((uint32_t)(writer) << FB_WR_WRITER_SHIFT) & FB_WR_WRITER_MASK) | \
   (((uint32_t)(array) << FB_WR_ARRAY_SHIFT) & FB_WR_ARRAY_MASK) | \
   (((uint32_t)(tile) << FB_WR_TILE_SHIFT) & FB_WR_TILE_MASK) | \
   (((uint32_t)(region) << FB_WR_REGION_SHIFT) & FB_WR_REGION_MASK))

/* cluster */
#define FB_CLUSTER_REG_SINKS      0u
#define FB_SINK_WRITER(w)         (1u << (uint32_t)(w))
#define FB_SINK_GATHER            0x4u

#endif
