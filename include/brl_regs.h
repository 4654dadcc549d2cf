/* Barite-LPM registers, command and completion formats */
#ifndef BRL_REGS_H
#define BRL_REGS_H

#include <stdint.h>

/* Register offsets on the AXI4-Lite port */
#define BRL_REG_ID            0x000u
#define BRL_REG_VERSION       0x004u
#define BRL_REG_BUILD0        0x008u
#define BRL_REG_BUILD1        0x00Cu
#define BRL_REG_STATUS        0x010u
#define BRL_REG_CONTROL       0x014u
#define BRL_REG_LOOKUPS       0x020u
#define BRL_REG_WALKS         0x024u
#define BRL_REG_BUBBLES       0x028u
#define BRL_REG_MALFORMED     0x02Cu
#define BRL_REG_CPL_OK        0x030u
#define BRL_REG_CPL_FULL      0x034u
#define BRL_REG_CPL_NOTFOUND  0x038u
#define BRL_REG_CPL_DUPLICATE 0x03Cu
#define BRL_REG_CPL_INVALID   0x040u
#define BRL_REG_ROUTES_V4     0x050u
#define BRL_REG_ROUTES_V6     0x054u
#define BRL_REG_HOST_ROUTES   0x058u
#define BRL_REG_ACL_V0        0x05Cu
#define BRL_REG_ACL_V1        0x060u
#define BRL_REG_LAST_ERROR    0x064u
#define BRL_REG_FREE_WORDS(n) (0x100u + 4u * (uint32_t)(n))
#define BRL_REG_LARGEST_CLASS(n) (0x180u + 4u * (uint32_t)(n))
/* Bank index n of FREE_WORDS and LARGEST_CLASS for the result bank */
#define BRL_FREE_WORDS_RESULT 16u
/* LARGEST_CLASS reads 0 to this, the granules of one page */
#define BRL_PAGE_GRANULES     32u
/* Delete reserve counted in FREE_WORDS, per node bank and in the result bank */
#define BRL_NODE_RESERVE_WORDS    120u
#define BRL_RESULT_RESERVE_SLOTS  435u

/* Completion counter of a status, e.g. BRL_REG_CPL(BRL_CPL_DUPLICATE) */
#define BRL_REG_CPL(status)   (BRL_REG_CPL_OK + 4u * (uint32_t)(status))

#define BRL_ID_VALUE          0x42524C4Du

/* VERSION, release 1.0 */
#define BRL_VERSION_VALUE        0x00010000u
#define BRL_VERSION_MAJOR_SHIFT  16
#define BRL_VERSION_MAJOR_MASK   0xFFFF0000u
#define BRL_VERSION_MINOR_SHIFT  0
#define BRL_VERSION_MINOR_MASK   0x0000FFFFu

/* BUILD0 */
#define BRL_BUILD0_NUM_VRF_SHIFT     0
#define BRL_BUILD0_NUM_VRF_MASK      0x0000FFFFu
#define BRL_BUILD0_NUM_TUPLES_SHIFT  16
#define BRL_BUILD0_NUM_TUPLES_MASK   0x00FF0000u
#define BRL_BUILD0_LARGE_SHIFT       24
#define BRL_BUILD0_LARGE_MASK        0x01000000u

/* BUILD1 */
#define BRL_BUILD1_LATENCY_SHIFT       0
#define BRL_BUILD1_LATENCY_MASK        0x000000FFu
#define BRL_BUILD1_HOST_BUCKETS_SHIFT  8
#define BRL_BUILD1_HOST_BUCKETS_MASK   0x0000FF00u
#define BRL_BUILD1_ACL_BUCKETS_SHIFT   16
#define BRL_BUILD1_ACL_BUCKETS_MASK    0x00FF0000u
#define BRL_BUILD1_RESULT_WORDS_SHIFT  24
#define BRL_BUILD1_RESULT_WORDS_MASK   0xFF000000u

/* STATUS */
#define BRL_STATUS_INIT_DONE      0x00000001u
#define BRL_STATUS_ROUTE_BUSY     0x00000002u
#define BRL_STATUS_ACL_BUSY       0x00000004u
#define BRL_STATUS_ACL_VERSION    0x00000008u
#define BRL_STATUS_ACL_CLEANUP    0x00000010u

/* CONTROL. The counter clear bit reads 0. */
#define BRL_CONTROL_DEFAULT_ACTION_SHIFT  0
#define BRL_CONTROL_DEFAULT_ACTION_MASK   0x0000000Fu
#define BRL_CONTROL_COUNTER_CLEAR         0x00000100u

/* LAST_ERROR, laid out like the low bits of a completion */
#define BRL_LAST_ERROR_TAG_SHIFT     0
#define BRL_LAST_ERROR_TAG_MASK      0x0000FFFFu
#define BRL_LAST_ERROR_OPCODE_SHIFT  16
#define BRL_LAST_ERROR_OPCODE_MASK   0x00FF0000u
#define BRL_LAST_ERROR_STATUS_SHIFT  24
#define BRL_LAST_ERROR_STATUS_MASK   0x0F000000u

/* Opcodes */
#define BRL_OP_ROUTE_ADD   0x01u
#define BRL_OP_ROUTE_DEL   0x02u
#define BRL_OP_ACL_ADD     0x03u
#define BRL_OP_ACL_DEL     0x04u
#define BRL_OP_ACL_COMMIT  0x05u

/* Beats per command */
#define BRL_BEATS_ROUTE       2u
#define BRL_BEATS_ACL_STAGE   4u
#define BRL_BEATS_ACL_COMMIT  1u

/* Completion status */
#define BRL_CPL_OK             0u
#define BRL_CPL_TABLE_FULL     1u
#define BRL_CPL_NOT_FOUND      2u
#define BRL_CPL_DUPLICATE      3u
#define BRL_CPL_INVALID        4u

/* Completion beat (64 bits) */
#define BRL_CPL_TAG_SHIFT     0
#define BRL_CPL_TAG_MASK      0x000000000000FFFFull
#define BRL_CPL_OPCODE_SHIFT  16
#define BRL_CPL_OPCODE_MASK   0x0000000000FF0000ull
#define BRL_CPL_STATUS_SHIFT  24
#define BRL_CPL_STATUS_MASK   0x000000000F000000ull

/*
 * Command beats are 128 bits. Positions below are bit offsets within the
 * beat and widths in bits. Addresses fill a whole beat, with IPv4 addresses
 * in bits [31:0]. Reserved bits must be written as zero.
 */

/* Beat 0, every command */
#define BRL_CMD0_OPCODE_POS   0
#define BRL_CMD0_OPCODE_W     8
#define BRL_CMD0_TAG_POS      8
#define BRL_CMD0_TAG_W        16

/* Beat 0, route and ACL stage commands */
#define BRL_CMD0_VRF_POS      28
#define BRL_CMD0_VRF_W        12
#define BRL_CMD0_FAM_POS      40
#define BRL_CMD0_FAM_W        1
#define BRL_FAM_V4            0u
#define BRL_FAM_V6            1u

/* Beat 0, route commands. Beat 1 holds the prefix. */
#define BRL_CMD0_LEN_POS      48
#define BRL_CMD0_LEN_W        8
#define BRL_CMD0_NH_POS       64
#define BRL_CMD0_NH_W         20

/* Beat 0, ACL stage commands. Beat 1 holds the source, beat 2 the destination. */
#define BRL_CMD0_TUPLE_POS    24
#define BRL_CMD0_TUPLE_W      4
#define BRL_CMD0_PRIO_POS     48
#define BRL_CMD0_PRIO_W       16
#define BRL_CMD0_RULE_POS     64
#define BRL_CMD0_RULE_W       16
#define BRL_CMD0_ACTION_POS   80
#define BRL_CMD0_ACTION_W     4
#define BRL_CMD0_PROTO_POS    88
#define BRL_CMD0_PROTO_W      8
#define BRL_CMD0_DSCP_POS     96
#define BRL_CMD0_DSCP_W       6

/* Beat 3, ACL stage commands */
#define BRL_CMD3_SPORT_POS        0
#define BRL_CMD3_SPORT_W          16
#define BRL_CMD3_DPORT_POS        16
#define BRL_CMD3_DPORT_W          16
#define BRL_CMD3_SRC_LEN_POS      32
#define BRL_CMD3_SRC_LEN_W        8
#define BRL_CMD3_DST_LEN_POS      40
#define BRL_CMD3_DST_LEN_W        8
#define BRL_CMD3_SPORT_LEN_POS    48
#define BRL_CMD3_SPORT_LEN_W      5
#define BRL_CMD3_DPORT_LEN_POS    56
#define BRL_CMD3_DPORT_LEN_W      5
#define BRL_CMD3_VRF_EXACT_POS    64
#define BRL_CMD3_PROTO_EXACT_POS  65
#define BRL_CMD3_DSCP_EXACT_POS   66

/* A command beat as four 32-bit words, word 0 holding bits [31:0] */
typedef struct {
  uint32_t word[4];
} brl_beat_t;

/* Writes a field of up to 32 bits, which may cross a word boundary (VRF does) */
static inline void brl_beat_set(brl_beat_t *beat, unsigned pos, unsigned width, uint32_t value)
{
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = pos + i;
    uint32_t mask = 1u << (bit % 32u);
    if ((value >> i) & 1u) {
      beat->word[bit / 32u] |= mask;
    } else {
      beat->word[bit / 32u] &= ~mask;
    }
  }
}

#endif /* BRL_REGS_H */
