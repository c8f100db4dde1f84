/* al_pcl inbound policy classifier register map, offsets relative to the block base */
#ifndef AL_PCL_REGS_H
#define AL_PCL_REGS_H

/* Registers */
#define AL_PCL_REG_ID 0x000u
#define AL_PCL_REG_CMD 0x004u
#define AL_PCL_REG_STATUS 0x008u
#define AL_PCL_REG_IRQ_STATUS 0x00Cu
#define AL_PCL_REG_IRQ_ENABLE 0x010u
#define AL_PCL_REG_HYST 0x014u
#define AL_PCL_REG_DEFAULT_RULE 0x018u
#define AL_PCL_REG_KEY0 0x020u
#define AL_PCL_REG_KEY1 0x024u
#define AL_PCL_REG_KEY2 0x028u
#define AL_PCL_REG_KEY3 0x02Cu
#define AL_PCL_REG_LOC 0x030u
#define AL_PCL_REG_DATA 0x034u

#define AL_PCL_ID_VALUE 0x50430100u

/* CMD */
#define AL_PCL_CMD_CODE_MASK 0xFu
#define AL_PCL_CMD_ADDR_SEL (1u << 8)

/* Command codes */
#define AL_PCL_CMD_XINSERT 1u
#define AL_PCL_CMD_XDELETE 2u
#define AL_PCL_CMD_XREAD 3u
#define AL_PCL_CMD_XWRITE 4u
#define AL_PCL_CMD_TREAD 5u
#define AL_PCL_CMD_TWRITE 6u
#define AL_PCL_CMD_RREAD 7u
#define AL_PCL_CMD_RWRITE 8u
#define AL_PCL_CMD_CLEAR 9u
#define AL_PCL_CMD_CONFIG 10u

/* STATUS */
#define AL_PCL_STATUS_INIT (1u << 0)
#define AL_PCL_STATUS_BUSY (1u << 1)
#define AL_PCL_STATUS_DONE (1u << 2)
#define AL_PCL_STATUS_CLK_ON (1u << 3)
#define AL_PCL_STATUS_ADDR_SEL (1u << 4)
#define AL_PCL_STATUS_RESULT_SHIFT 8u
#define AL_PCL_STATUS_RESULT_MASK (0xFu << AL_PCL_STATUS_RESULT_SHIFT)
#define AL_PCL_STATUS_RESULT(status) \
  (((unsigned)(status) & AL_PCL_STATUS_RESULT_MASK) >> AL_PCL_STATUS_RESULT_SHIFT)

/* Results, STATUS.RESULT */
#define AL_PCL_RESULT_OK 0u
#define AL_PCL_RESULT_INSERTED 1u
#define AL_PCL_RESULT_UPDATED 2u
#define AL_PCL_RESULT_FULL 3u
#define AL_PCL_RESULT_DELETED 4u
#define AL_PCL_RESULT_NOT_FOUND 5u

/* IRQ_STATUS and IRQ_ENABLE */
#define AL_PCL_IRQ_DONE (1u << 0)

/* HYST */
#define AL_PCL_HYST_MASK 0xFFu
#define AL_PCL_HYST_RESET 32u

/* KEY2 and KEY3 */
#define AL_PCL_KEY2_SPORT_SHIFT 16u
#define AL_PCL_KEY2_DPORT_MASK 0xFFFFu
#define AL_PCL_KEY3_PROTO_MASK 0xFFu
#define AL_PCL_KEY3_FRAG (1u << 8)

/* LOC */
#define AL_PCL_LOC_INDEX_MASK 0xFFFu
#define AL_PCL_LOC_LEVEL_SHIFT 16u
#define AL_PCL_LOC_LEVEL_MASK (0x7u << AL_PCL_LOC_LEVEL_SHIFT)
#define AL_PCL_LOC_WAY (1u << 20)
#define AL_PCL_LOC_BANK (1u << 24)
#define AL_PCL_LOC_EXACT(bank, way, row) \
  ((((unsigned)(bank) & 1u) << 24) | (((unsigned)(way) & 1u) << 20) | ((unsigned)(row) & 0x1FFu))
#define AL_PCL_LOC_TRIE(level, index) \
  ((((unsigned)(level) & 0x7u) << AL_PCL_LOC_LEVEL_SHIFT) | ((unsigned)(index) & AL_PCL_LOC_INDEX_MASK))

/* DATA, exact entry (XREAD, XWRITE, XINSERT) */
#define AL_PCL_XDATA_RULE_MASK 0x3FFu
#define AL_PCL_XDATA_VALID (1u << 31)

/* DATA, trie entry (TREAD, TWRITE) */
#define AL_PCL_TDATA_RULE_MASK 0x3FFu
#define AL_PCL_TDATA_RULE_VALID (1u << 15)
#define AL_PCL_TDATA_CHILD_SHIFT 16u
#define AL_PCL_TDATA_CHILD_MASK (0xFFu << AL_PCL_TDATA_CHILD_SHIFT)
#define AL_PCL_TDATA_CHILD_VALID (1u << 31)

/* Rule word (DATA for RREAD, RWRITE and CONFIG, and DEFAULT_RULE) */
#define AL_PCL_RULE_CLASS_MASK 0xFFu
#define AL_PCL_RULE_SA_SHIFT 8u
#define AL_PCL_RULE_SA_MASK (0xFFu << AL_PCL_RULE_SA_SHIFT)
#define AL_PCL_RULE_PROTO_SHIFT 16u
#define AL_PCL_RULE_PROTO_MASK (0xFFu << AL_PCL_RULE_PROTO_SHIFT)
#define AL_PCL_RULE_PERMIT (1u << 24)
#define AL_PCL_RULE_SA_CHECK (1u << 25)
#define AL_PCL_RULE_PROTO_CHECK (1u << 26)
#define AL_PCL_RULE_MASK 0x07FFFFFFu

/* Table sizes */
#define AL_PCL_EXACT_ROWS 512u
#define AL_PCL_TRIE_LEVELS 7u
#define AL_PCL_TRIE_L0_ENTRIES 256u
#define AL_PCL_TRIE_NODES 256u
#define AL_PCL_RULES 1024u

/* Exact hash polynomials without the x^9 term, bank 0 and bank 1 */
#define AL_PCL_HASH_POLY0 0x011u
#define AL_PCL_HASH_POLY1 0x059u

/* Counters, 64 bits at 0x100 + 8n; read the low word first */
#define AL_PCL_CNT_BASE 0x100u
#define AL_PCL_CNT_LO(n) (AL_PCL_CNT_BASE + 8u * (n))
#define AL_PCL_CNT_HI(n) (AL_PCL_CNT_BASE + 8u * (n) + 4u)
#define AL_PCL_CNT_PERMIT_PKTS 0u
#define AL_PCL_CNT_PERMIT_BYTES 1u
#define AL_PCL_CNT_HIT_EXACT 2u
#define AL_PCL_CNT_HIT_PREFIX 3u
#define AL_PCL_CNT_HIT_DEFAULT 4u
#define AL_PCL_CNT_DROP_MALFORMED 5u
#define AL_PCL_CNT_DROP_DISCARD 6u
#define AL_PCL_CNT_DROP_DEFAULT 7u
#define AL_PCL_CNT_DROP_SA 8u
#define AL_PCL_CNT_DROP_PROTO 9u
#define AL_PCL_COUNTERS 10u

#endif /* AL_PCL_REGS_H */
