// al_pcl shared constants, included inside module bodies

// Every unit takes only the constants it needs
/* verilator lint_off UNUSEDPARAM */

// Streams
localparam PCL_DATA_W = 64;
localparam PCL_KEEP_W = 8;
localparam PCL_SA_W = 8;
localparam PCL_CLASS_W = 8;
localparam PCL_S_USER_W = PCL_SA_W + 1;
localparam PCL_M_USER_W = PCL_SA_W + 1 + PCL_CLASS_W;

// s_axis_tuser and m_axis_tuser fields
localparam PCL_USER_SA_LSB = 0;
localparam PCL_USER_PROT = 8;
localparam PCL_USER_CLASS_LSB = 9;

// Key: source, destination, protocol, source port, destination port and the
// non-initial-fragment bit, most significant field first
localparam PCL_KEY_W = 105;
localparam PCL_KEY_SRC_LSB = 73;
localparam PCL_KEY_DST_LSB = 41;
localparam PCL_KEY_PROTO_LSB = 33;
localparam PCL_KEY_SPORT_LSB = 17;
localparam PCL_KEY_DPORT_LSB = 1;
localparam PCL_KEY_FRAG = 0;
localparam PCL_ADDR_W = 32;
localparam PCL_PROTO_W = 8;
localparam PCL_PORT_W = 16;

// IPv4 header
localparam PCL_IP_VERSION = 4'd4;
localparam PCL_IHL_MIN = 4'd5;
localparam PCL_PROTO_TCP = 8'd6;
localparam PCL_PROTO_UDP = 8'd17;
localparam PCL_PROTO_SCTP = 8'd132;

// Rules and tables
localparam PCL_RULES = 1024;
localparam PCL_RULE_IDX_W = 10;
localparam PCL_RULE_W = 32;
localparam PCL_EXACT_ROWS = 512;
localparam PCL_EXACT_ROW_W = 9;
localparam PCL_EXACT_BANKS = 2;
localparam PCL_EXACT_WAYS = 2;
localparam PCL_EXACT_ENTRY_W = PCL_KEY_W + PCL_RULE_IDX_W + 1;
localparam PCL_TRIE_LEVELS = 7;
localparam PCL_TRIE_LEVEL_W = 3;
localparam PCL_TRIE_NODES = 256;
localparam PCL_TRIE_NODE_W = 8;
localparam PCL_TRIE_L0_ENTRIES = 256;
localparam PCL_TRIE_STRIDE = 4;
localparam PCL_TRIE_INDEX_W = 12;
localparam PCL_TRIE_ENTRY_W = 20;

// Hash polynomials of the two exact banks, x^9 + x^4 + 1 and
// x^9 + x^6 + x^4 + x^3 + 1, without the x^9 term
localparam [PCL_EXACT_ROW_W-1:0] PCL_HASH_POLY0 = 9'h011;
localparam [PCL_EXACT_ROW_W-1:0] PCL_HASH_POLY1 = 9'h059;

// Exact entry: valid, key, rule index
localparam PCL_XENT_VALID = 115;
localparam PCL_XENT_KEY_LSB = 10;
localparam PCL_XENT_RULE_LSB = 0;

// Trie entry: child valid, child node, rule valid, rule index
localparam PCL_TENT_CHILD_VALID = 19;
localparam PCL_TENT_CHILD_LSB = 11;
localparam PCL_TENT_RULE_VALID = 10;
localparam PCL_TENT_RULE_LSB = 0;

// Rule word, as in the rule table, the DATA register and DEFAULT_RULE
localparam PCL_RULE_CLASS_LSB = 0;
localparam PCL_RULE_SA_LSB = 8;
localparam PCL_RULE_PROTO_LSB = 16;
localparam PCL_RULE_PERMIT = 24;
localparam PCL_RULE_SA_CHECK = 25;
localparam PCL_RULE_PROTO_CHECK = 26;
localparam [PCL_RULE_W-1:0] PCL_RULE_MASK = 32'h07FF_FFFF;

// Pipeline: cycles from the issue register to the exact and prefix results
localparam PCL_LAT_LOOKUP = 22;

// Pipeline slot kinds on the issue bus
localparam PCL_KIND_W = 4;
localparam [PCL_KIND_W-1:0] PCL_KIND_NONE = 4'd0;
localparam [PCL_KIND_W-1:0] PCL_KIND_KEY = 4'd1;
localparam [PCL_KIND_W-1:0] PCL_KIND_XPROBE = 4'd2;
localparam [PCL_KIND_W-1:0] PCL_KIND_XREAD = 4'd3;
localparam [PCL_KIND_W-1:0] PCL_KIND_XWRITE = 4'd4;
localparam [PCL_KIND_W-1:0] PCL_KIND_XCLEAR = 4'd5;
localparam [PCL_KIND_W-1:0] PCL_KIND_TREAD = 4'd6;
localparam [PCL_KIND_W-1:0] PCL_KIND_TWRITE = 4'd7;
localparam [PCL_KIND_W-1:0] PCL_KIND_RREAD = 4'd8;
localparam [PCL_KIND_W-1:0] PCL_KIND_RWRITE = 4'd9;
localparam [PCL_KIND_W-1:0] PCL_KIND_DEFAULT = 4'd10;
localparam [PCL_KIND_W-1:0] PCL_KIND_ADDR_SEL = 4'd11;

// Token location: bank, way, level and index (row, level-0 entry,
// node * 16 + nibble, or rule index)
localparam PCL_LOC_W = 17;
localparam PCL_LOC_INDEX_LSB = 0;
localparam PCL_LOC_LEVEL_LSB = 12;
localparam PCL_LOC_WAY = 15;
localparam PCL_LOC_BANK = 16;

// Token data: an exact entry, a trie entry or a rule word in the low bits
localparam PCL_TOK_DATA_W = PCL_EXACT_ENTRY_W;

// Descriptor: lookup pending, malformed, SA index, protected flag
localparam PCL_DESC_W = 11;
localparam PCL_DESC_LOOKUP = 10;
localparam PCL_DESC_MALFORMED = 9;
localparam PCL_DESC_PROT = 8;
localparam PCL_DESC_SA_LSB = 0;
localparam PCL_DESC_DEPTH = 64;

// Verdict: permit, reason, hit source, class
localparam PCL_VERDICT_W = 14;
localparam PCL_VERDICT_CLASS_LSB = 0;
localparam PCL_VERDICT_HIT_LSB = 8;
localparam PCL_VERDICT_REASON_LSB = 10;
localparam PCL_VERDICT_PERMIT = 13;
localparam PCL_VERDICT_DEPTH = 22;

// Hit sources
localparam PCL_HIT_W = 2;
localparam [PCL_HIT_W-1:0] PCL_HIT_DEFAULT = 2'd0;
localparam [PCL_HIT_W-1:0] PCL_HIT_EXACT = 2'd1;
localparam [PCL_HIT_W-1:0] PCL_HIT_PREFIX = 2'd2;

// Drop reasons of a looked-up packet, in order of precedence
localparam PCL_REASON_W = 3;
localparam [PCL_REASON_W-1:0] PCL_REASON_NONE = 3'd0;
localparam [PCL_REASON_W-1:0] PCL_REASON_DISCARD = 3'd1;
localparam [PCL_REASON_W-1:0] PCL_REASON_DEFAULT = 3'd2;
localparam [PCL_REASON_W-1:0] PCL_REASON_SA = 3'd3;
localparam [PCL_REASON_W-1:0] PCL_REASON_PROTO = 3'd4;

// Packet FIFO
localparam PCL_FIFO_DEPTH = 64;
localparam PCL_FIFO_W = PCL_DATA_W + PCL_KEEP_W + 1;

// APB and registers
localparam PCL_APB_ADDR_W = 12;
localparam PCL_APB_DATA_W = 32;

localparam PCL_REG_ID = 12'h000;
localparam PCL_ID_VALUE = 32'h5043_0100;
localparam PCL_REG_CMD = 12'h004;
localparam PCL_REG_STATUS = 12'h008;
localparam PCL_REG_IRQ_STATUS = 12'h00C;
localparam PCL_REG_IRQ_ENABLE = 12'h010;
localparam PCL_REG_HYST = 12'h014;
localparam PCL_REG_DEFAULT_RULE = 12'h018;
localparam PCL_REG_KEY0 = 12'h020;
localparam PCL_REG_KEY1 = 12'h024;
localparam PCL_REG_KEY2 = 12'h028;
localparam PCL_REG_KEY3 = 12'h02C;
localparam PCL_REG_LOC = 12'h030;
localparam PCL_REG_DATA = 12'h034;
localparam PCL_REG_CNT_BASE = 12'h100;
localparam PCL_COUNTERS = 10;

// CMD fields
localparam PCL_CMD_CODE_W = 4;
localparam PCL_CMD_ADDR_SEL = 8;

// Command codes; every other code is refused
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_XINSERT = 4'd1;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_XDELETE = 4'd2;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_XREAD = 4'd3;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_XWRITE = 4'd4;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_TREAD = 4'd5;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_TWRITE = 4'd6;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_RREAD = 4'd7;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_RWRITE = 4'd8;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_CLEAR = 4'd9;
localparam [PCL_CMD_CODE_W-1:0] PCL_CMD_CONFIG = 4'd10;

// STATUS fields
localparam PCL_STATUS_INIT = 0;
localparam PCL_STATUS_BUSY = 1;
localparam PCL_STATUS_DONE = 2;
localparam PCL_STATUS_CLK_ON = 3;
localparam PCL_STATUS_ADDR_SEL = 4;
localparam PCL_STATUS_RESULT_LSB = 8;
localparam PCL_RESULT_W = 4;

// Command results
localparam [PCL_RESULT_W-1:0] PCL_RESULT_OK = 4'd0;
localparam [PCL_RESULT_W-1:0] PCL_RESULT_INSERTED = 4'd1;
localparam [PCL_RESULT_W-1:0] PCL_RESULT_UPDATED = 4'd2;
localparam [PCL_RESULT_W-1:0] PCL_RESULT_FULL = 4'd3;
localparam [PCL_RESULT_W-1:0] PCL_RESULT_DELETED = 4'd4;
localparam [PCL_RESULT_W-1:0] PCL_RESULT_NOT_FOUND = 4'd5;

// IRQ_STATUS and IRQ_ENABLE fields
localparam PCL_IRQ_DONE = 0;

// HYST register
localparam PCL_HYST_W = 8;
localparam PCL_HYST_RESET = 8'd32;

// LOC register fields
localparam PCL_LOCREG_INDEX_LSB = 0;
localparam PCL_LOCREG_LEVEL_LSB = 16;
localparam PCL_LOCREG_WAY = 20;
localparam PCL_LOCREG_BANK = 24;

// Counters, 64 bits each at PCL_REG_CNT_BASE + 8 * n, low word first
localparam PCL_CNT_PERMIT_PKTS = 0;
localparam PCL_CNT_PERMIT_BYTES = 1;
localparam PCL_CNT_HIT_EXACT = 2;
localparam PCL_CNT_HIT_PREFIX = 3;
localparam PCL_CNT_HIT_DEFAULT = 4;
localparam PCL_CNT_DROP_MALFORMED = 5;
localparam PCL_CNT_DROP_DISCARD = 6;
localparam PCL_CNT_DROP_DEFAULT = 7;
localparam PCL_CNT_DROP_SA = 8;
localparam PCL_CNT_DROP_PROTO = 9;
