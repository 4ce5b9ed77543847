#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../sw/fb_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct fb_header_value {
    const char *name;
    uint32_t value;
};

#define FB_HEADER_VALUE(expr) {#expr, (uint32_t)(expr)}

static const struct fb_header_value header_values[] = {
    /* offsets */
    FB_HEADER_VALUE(FB_REG_ID),
    FB_HEADER_VALUE(FB_REG_CAPABILITY),
    FB_HEADER_VALUE(FB_REG_CONTROL),
    FB_HEADER_VALUE(FB_REG_STATUS),
    FB_HEADER_VALUE(FB_REG_INT_STATUS),
    FB_HEADER_VALUE(FB_REG_INT_ENABLE),
    FB_HEADER_VALUE(FB_REG_URGENT_CLUSTERS),
    FB_HEADER_VALUE(FB_REG_WDOG_LIMIT),
    FB_HEADER_VALUE(FB_REG_FATAL_ADDR_LO),
    FB_HEADER_VALUE(FB_REG_FATAL_ADDR_HI),
    FB_HEADER_VALUE(FB_REG_CYCLES),
    FB_HEADER_VALUE(FB_REG_NQ_BASE_LO),
    FB_HEADER_VALUE(FB_REG_NQ_BASE_HI),
    FB_HEADER_VALUE(FB_REG_NQ_SIZE),
    FB_HEADER_VALUE(FB_REG_NQ_HEAD),
    FB_HEADER_VALUE(FB_REG_NQ_TAIL),
    FB_HEADER_VALUE(FB_REG_UQ_BASE_LO),
    FB_HEADER_VALUE(FB_REG_UQ_BASE_HI),
    FB_HEADER_VALUE(FB_REG_UQ_SIZE),
    FB_HEADER_VALUE(FB_REG_UQ_HEAD),
    FB_HEADER_VALUE(FB_REG_UQ_TAIL),
    FB_HEADER_VALUE(FB_REG_CQ_BASE_LO),
    FB_HEADER_VALUE(FB_REG_CQ_BASE_HI),
    FB_HEADER_VALUE(FB_REG_CQ_SIZE),
    FB_HEADER_VALUE(FB_REG_CQ_HEAD),
    FB_HEADER_VALUE(FB_REG_CQ_TAIL),
    FB_HEADER_VALUE(FB_REG_CLUSTER_STATUS(0)),
    FB_HEADER_VALUE(FB_REG_CLUSTER_STATUS(1)),
    FB_HEADER_VALUE(FB_REG_CLUSTER_STATUS(2)),
    FB_HEADER_VALUE(FB_REG_CLUSTER_STATUS(3)),

    /* reset values */
    FB_HEADER_VALUE(FB_ID_VALUE),
    FB_HEADER_VALUE(FB_URGENT_CLUSTERS_RESET),
    FB_HEADER_VALUE(FB_WDOG_LIMIT_RESET),

    /* fields */
    FB_HEADER_VALUE(FB_ID_MINOR_MASK),
    FB_HEADER_VALUE(FB_ID_MINOR_SHIFT),
    FB_HEADER_VALUE(FB_ID_MAJOR_MASK),
    FB_HEADER_VALUE(FB_ID_MAJOR_SHIFT),
    FB_HEADER_VALUE(FB_ID_BLOCK_MASK),
    FB_HEADER_VALUE(FB_ID_BLOCK_SHIFT),
    FB_HEADER_VALUE(FB_CAP_CLUSTERS_MASK),
    FB_HEADER_VALUE(FB_CAP_CLUSTERS_SHIFT),
    FB_HEADER_VALUE(FB_CAP_TILES_MASK),
    FB_HEADER_VALUE(FB_CAP_TILES_SHIFT),
    FB_HEADER_VALUE(FB_CAP_TAGS_MASK),
    FB_HEADER_VALUE(FB_CAP_TAGS_SHIFT),
    FB_HEADER_VALUE(FB_NUM_CLUSTERS),
    FB_HEADER_VALUE(FB_NUM_TILES),
    FB_HEADER_VALUE(FB_CONTROL_ENABLE),
    FB_HEADER_VALUE(FB_STATUS_REG_FATAL),
    FB_HEADER_VALUE(FB_STATUS_REG_NORMAL_BUSY),
    FB_HEADER_VALUE(FB_STATUS_REG_URGENT_BUSY),
    FB_HEADER_VALUE(FB_INT_NORMAL_DONE),
    FB_HEADER_VALUE(FB_INT_URGENT_DONE),
    FB_HEADER_VALUE(FB_INT_JOB_ERROR),
    FB_HEADER_VALUE(FB_INT_FATAL),
    FB_HEADER_VALUE(FB_INT_ALL),
    FB_HEADER_VALUE(FB_RING_SIZE_MASK),
    FB_HEADER_VALUE(FB_RING_SIZE_MAX_LOG2),
    FB_HEADER_VALUE(FB_RING_INDEX_MASK),
    FB_HEADER_VALUE(FB_RING_BASE_LO_MASK),
    FB_HEADER_VALUE(FB_ADDR_HI_MASK),
    FB_HEADER_VALUE(FB_CLUSTER_BUSY),
    FB_HEADER_VALUE(FB_CLUSTER_URGENT),
    FB_HEADER_VALUE(FB_CLUSTER_JOB_MASK),
    FB_HEADER_VALUE(FB_CLUSTER_JOB_SHIFT),

    /* ring entry */
    FB_HEADER_VALUE(sizeof(fb_ring_entry_t)),
    FB_HEADER_VALUE(offsetof(fb_ring_entry_t, desc_addr_lo)),
    FB_HEADER_VALUE(offsetof(fb_ring_entry_t, desc_addr_hi)),
    FB_HEADER_VALUE(offsetof(fb_ring_entry_t, desc_len)),
    FB_HEADER_VALUE(offsetof(fb_ring_entry_t, tag)),
    FB_HEADER_VALUE(offsetof(fb_ring_entry_t, user)),

    /* descriptor header */
    FB_HEADER_VALUE(sizeof(fb_desc_header_t)),
    FB_HEADER_VALUE(offsetof(fb_desc_header_t, entries)),
    FB_HEADER_VALUE(offsetof(fb_desc_header_t, summary_addr_lo)),
    FB_HEADER_VALUE(offsetof(fb_desc_header_t, summary_addr_hi)),
    FB_HEADER_VALUE(FB_DESC_MAGIC),
    FB_HEADER_VALUE(FB_DESC_CLUSTERS_MASK),
    FB_HEADER_VALUE(FB_DESC_VTYPE_MASK),
    FB_HEADER_VALUE(FB_DESC_MAGIC_MASK),
    FB_HEADER_VALUE(FB_DESC_WORD0(3, 2)),
    FB_HEADER_VALUE(FB_DESC_LEN(5)),
    FB_HEADER_VALUE(sizeof(fb_desc_entry_t)),
    FB_HEADER_VALUE(FB_ENTRY_WORD0(2, 0x1234)),

    /* completion record */
    FB_HEADER_VALUE(sizeof(fb_record_t)),
    FB_HEADER_VALUE(offsetof(fb_record_t, word1)),
    FB_HEADER_VALUE(offsetof(fb_record_t, err_addr_lo)),
    FB_HEADER_VALUE(offsetof(fb_record_t, err_addr_hi)),
    FB_HEADER_VALUE(offsetof(fb_record_t, err_info)),
    FB_HEADER_VALUE(offsetof(fb_record_t, cycles)),
    FB_HEADER_VALUE(FB_RECORD_STATUS_MASK),
    FB_HEADER_VALUE(FB_RECORD_CLASS_MASK),
    FB_HEADER_VALUE(FB_RECORD_JOB_MASK),
    FB_HEADER_VALUE(FB_RECORD_ERR_UNIT_MASK),
    FB_HEADER_VALUE(FB_STATUS_OK),
    FB_HEADER_VALUE(FB_STATUS_DESCRIPTOR),
    FB_HEADER_VALUE(FB_STATUS_FETCH),
    FB_HEADER_VALUE(FB_STATUS_READ),
    FB_HEADER_VALUE(FB_STATUS_WRITE),
    FB_HEADER_VALUE(FB_STATUS_STREAM),
    FB_HEADER_VALUE(FB_STATUS_OVERFLOW),
    FB_HEADER_VALUE(FB_STATUS_TIMEOUT),
    FB_HEADER_VALUE(FB_CLASS_NORMAL),
    FB_HEADER_VALUE(FB_CLASS_URGENT),
};

static int values_checked;

/* 1 when the header holds the expected value, 0 when it differs, -1 when the name is unknown */
int fb_regs_header_check(const char *name, unsigned int expected)
{
    size_t i;
    for (i = 0; i < sizeof header_values / sizeof header_values[0]; i++) {
        if (strcmp(header_values[i].name, name) == 0) {
            values_checked++;
            if (header_values[i].value != expected) {
                printf("fb_regs.h: %s is 0x%08X, the interface specifies 0x%08X\n", name,
                       (unsigned)header_values[i].value, expected);
                return 0;
            }
            return 1;
        }
    }
    printf("fb_regs.h: no value named %s\n", name);
    return -1;
}

/* header values that no check has named yet */
int fb_regs_header_unchecked(void)
{
    return (int)(sizeof header_values / sizeof header_values[0]) - values_checked;
}

#ifdef __cplusplus
}
#endif
