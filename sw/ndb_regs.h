/* Nouadhibou-LDPC register map */

#ifndef NDB_REGS_H
#define NDB_REGS_H

#include <stdint.h>

/* Byte offsets of the 32-bit registers on the register bus */
#define NDB_ID                    0x000u
#define NDB_BUILD                 0x004u
#define NDB_CTRL                  0x008u
#define NDB_ITER_CAP              0x00Cu
#define NDB_OFFSETS               0x010u
#define NDB_ERASED_THRESHOLD      0x014u
#define NDB_ROUND_TIMEOUT         0x018u
#define NDB_RETRY_CTRL            0x01Cu
#define NDB_CPL_BASE_LO           0x020u
#define NDB_CPL_BASE_HI           0x024u
#define NDB_CPL_SIZE              0x028u
#define NDB_CPL_TAIL              0x02Cu
#define NDB_CPL_HEAD              0x030u
#define NDB_ESC_TAIL              0x034u
#define NDB_ESC_HEAD              0x038u
#define NDB_LLR_COMMIT            0x03Cu
#define NDB_IRQ_STATUS            0x040u
#define NDB_IRQ_ENABLE            0x044u
#define NDB_CNT_CLEAR             0x048u
#define NDB_CELL_TYPE             0x04Cu
#define NDB_FEATURES              0x050u
#define NDB_BLOCK_ROWS            0x054u

/* Counters, 32 bits, saturating, read-only */
#define NDB_JOBS_ACCEPTED         0x100u
#define NDB_JOBS_COMPLETED        0x104u
#define NDB_JOBS_ESCALATED        0x108u
#define NDB_MISCORRECTIONS        0x10Cu
#define NDB_XFER_ERRORS           0x110u
#define NDB_NAND_ERRORS           0x114u
#define NDB_TIMEOUTS              0x118u
#define NDB_STALE_BEATS           0x11Cu
#define NDB_STALE_RSP             0x120u
#define NDB_DP_ERRORS             0x124u
#define NDB_ERASED_PAGES          0x128u
#define NDB_ROUNDS                0x12Cu
#define NDB_REBUILDS              0x130u
#define NDB_REBUILD_FAILURES      0x134u
#define NDB_REFITS                0x138u
#define NDB_REFIT_SKIPS           0x13Cu
#define NDB_DECODES(core)         (0x140u + 8u * (uint32_t)(core))
#define NDB_ITERATIONS(core)      (0x144u + 8u * (uint32_t)(core))

/* Windows */
#define NDB_RETRY_TABLE_BASE      0x400u
#define NDB_LLR_TABLE_BASE        0x800u
#define NDB_LLR_TABLE4_BASE       0x2000u
#define NDB_ESC_RING_BASE         0x1000u
#define NDB_QLC_LLR_TABLE_BASE    0x3000u
#define NDB_QLC_LLR_TABLE4_BASE   0x3800u
#define NDB_NBR_LLR_TABLE_BASE    0x4000u
#define NDB_NBR_LLR_TABLE4_BASE   0x4800u

/* Reset values */
#define NDB_ID_VALUE              0x4E444201u
#define NDB_CTRL_RESET            0x00000006u
#define NDB_ITER_CAP_RESET        0x0000001Fu
#define NDB_OFFSETS_RESET         0x00000001u
#define NDB_ERASED_THRESHOLD_RESET 0x00000040u
#define NDB_ROUND_TIMEOUT_RESET   0x00040000u
#define NDB_RETRY_CTRL_RESET      0x00000009u
#define NDB_CPL_BASE_LO_RESET     0x00000000u
#define NDB_CPL_BASE_HI_RESET     0x00000000u
#define NDB_CPL_SIZE_RESET        0x00000010u
#define NDB_CPL_TAIL_RESET        0x00000000u
#define NDB_CPL_HEAD_RESET        0x00000000u
#define NDB_ESC_TAIL_RESET        0x00000000u
#define NDB_ESC_HEAD_RESET        0x00000000u
#define NDB_IRQ_STATUS_RESET      0x00000000u
#define NDB_IRQ_ENABLE_RESET      0x00000000u
#define NDB_CELL_TYPE_RESET       0x00000000u
#define NDB_BLOCK_ROWS_RESET      0x00000008u
#define NDB_FEATURES_VALUE        0x00000007u

/* BUILD */
#define NDB_BUILD_CORES_SHIFT     0
#define NDB_BUILD_CORES_MASK      0x00000003u
#define NDB_BUILD_JOBS_SHIFT      8
#define NDB_BUILD_JOBS_MASK       0x00007F00u
#define NDB_BUILD_DIES_SHIFT      16
#define NDB_BUILD_DIES_MASK       0x001F0000u
#define NDB_BUILD_ESC_SHIFT       24
#define NDB_BUILD_ESC_MASK        0x1F000000u

/* CTRL */
#define NDB_CTRL_CN_MODE_SHIFT    0
#define NDB_CTRL_CN_MODE_MASK     0x00000001u
#define NDB_CTRL_SOFT_EN_SHIFT    1
#define NDB_CTRL_SOFT_EN_MASK     0x00000002u
#define NDB_CTRL_REBUILD_EN_SHIFT 2
#define NDB_CTRL_REBUILD_EN_MASK  0x00000004u
#define NDB_CTRL_SOFT4_EN_SHIFT   3
#define NDB_CTRL_SOFT4_EN_MASK    0x00000008u
#define NDB_CTRL_NBR_EN_SHIFT     4
#define NDB_CTRL_NBR_EN_MASK      0x00000010u
#define NDB_CN_OFFSET_MIN_SUM     0u
#define NDB_CN_CORRECTED          1u

/* ITER_CAP holds the cap minus 1 */
#define NDB_ITER_CAP_SHIFT        0
#define NDB_ITER_CAP_MASK         0x0000001Fu

/* OFFSETS */
#define NDB_OFFSETS_BETA_SHIFT    0
#define NDB_OFFSETS_BETA_MASK     0x0000000Fu
#define NDB_OFFSETS_BETA_C_SHIFT  8
#define NDB_OFFSETS_BETA_C_MASK   0x00000F00u

/* ERASED_THRESHOLD */
#define NDB_ERASED_THRESHOLD_SHIFT 0
#define NDB_ERASED_THRESHOLD_MASK 0x0000FFFFu

/* RETRY_CTRL: a retry count above 9 is stored as 9 */
#define NDB_RETRY_COUNT_SHIFT     0
#define NDB_RETRY_COUNT_MASK      0x0000000Fu
#define NDB_RETRY_COUNT_MAX       9u
#define NDB_ONES_MARGIN_SHIFT     16
#define NDB_ONES_MARGIN_MASK      0xFFFF0000u

/* Completion ring */
#define NDB_CPL_BASE_LO_SHIFT     4
#define NDB_CPL_BASE_LO_MASK      0xFFFFFFF0u
#define NDB_CPL_SIZE_SHIFT        0
#define NDB_CPL_SIZE_MASK         0x0000FFFFu
#define NDB_CPL_TAIL_INDEX_SHIFT  0
#define NDB_CPL_TAIL_INDEX_MASK   0x0000FFFFu
#define NDB_CPL_TAIL_PHASE_SHIFT  16
#define NDB_CPL_TAIL_PHASE_MASK   0x00010000u
#define NDB_CPL_HEAD_SHIFT        0
#define NDB_CPL_HEAD_MASK         0x0000FFFFu
#define NDB_CPL_RECORD_BYTES      16u

/* Completion record bytes */
#define NDB_CPL_REC_TAG           0u
#define NDB_CPL_REC_STATUS        2u
#define NDB_CPL_REC_ROUNDS        3u
#define NDB_CPL_REC_ITER          4u
#define NDB_CPL_REC_FLAGS         5u
#define NDB_CPL_REC_SLOT          6u
#define NDB_CPL_REC_SENSE         7u
#define NDB_CPL_REC_LBA           8u
#define NDB_CPL_STATUS_OK         0u
#define NDB_CPL_STATUS_ERASED     1u
#define NDB_CPL_FLAG_SOFT         0x01u
#define NDB_CPL_FLAG_REBUILT      0x02u
#define NDB_CPL_FLAG_PHASE        0x80u

/* Escalation ring indexes count modulo twice the number of entries */
#define NDB_ESC_INDEX_SHIFT       0
#define NDB_ESC_INDEX_MASK        0x0000001Fu

/* LLR_COMMIT: bit 8 names the wide tables, bit 9 the QLC tables and bit 10
 * the neighbor tables, with bit 8 for sense count 4. Bit 9 is ignored with
 * bit 10 set. */
#define NDB_LLR_COMMIT_SHIFT      0
#define NDB_LLR_COMMIT_MASK       0x000000FFu
#define NDB_LLR_COMMIT_WIDE       0x00000100u
#define NDB_LLR_COMMIT_QLC        0x00000200u
#define NDB_LLR_COMMIT_NBR        0x00000400u

/* IRQ_STATUS and IRQ_ENABLE */
#define NDB_IRQ_CPL               0x00000001u
#define NDB_IRQ_ESC               0x00000002u
#define NDB_IRQ_DP_ERROR          0x00000004u
#define NDB_IRQ_XFER_ERROR        0x00000008u
#define NDB_IRQ_MISCORRECT        0x00000010u
#define NDB_IRQ_STALE             0x00000020u
#define NDB_IRQ_REBUILD_FAIL      0x00000040u
#define NDB_IRQ_ALL               0x0000007Fu

/* CNT_CLEAR */
#define NDB_CNT_CLEAR_ALL         0x00000001u

/* CELL_TYPE: bit d holds the cell type of die d. The bits of dies at or
 * above the build's die count read 0 and are ignored on write. */
#define NDB_CELL_TLC              0u
#define NDB_CELL_QLC              1u
#define NDB_CELL_TYPE_DIE(die)    (1u << (uint32_t)(die))

/* FEATURES: additions to the first release that the block holds. Bits not
   named here read 0 and stand for features that this header does not know. */
#define NDB_FEATURES_SOFT4        (1u << 0)
#define NDB_FEATURES_QLC          (1u << 1)
#define NDB_FEATURES_NEIGHBOR     (1u << 2)

/* BLOCK_ROWS: rows of a block as a power of two, a value above 24 is stored
 * as 24. The last row of a block has its low BLOCK_ROWS bits all ones. */
#define NDB_BLOCK_ROWS_SHIFT      0
#define NDB_BLOCK_ROWS_MASK       0x0000001Fu
#define NDB_BLOCK_ROWS_MAX        24u
#define NDB_BLOCK_ROW_MASK(block_rows) ((1u << (uint32_t)(block_rows)) - 1u)
#define NDB_LAST_BLOCK_ROW(row, block_rows) \
  (((uint32_t)(row) & NDB_BLOCK_ROW_MASK(block_rows)) == NDB_BLOCK_ROW_MASK(block_rows))

/* Page types; top exists on QLC dies only */
#define NDB_PAGE_LOWER            0u
#define NDB_PAGE_MIDDLE           1u
#define NDB_PAGE_UPPER            2u
#define NDB_PAGE_TOP              3u
#define NDB_TLC_PAGE_TYPES        3u
#define NDB_QLC_PAGE_TYPES        4u

/* Page kinds: TLC lower, middle and upper 0 to 2, QLC lower to top 3 to 6 */
#define NDB_PAGE_KINDS            7u
#define NDB_PAGE_KIND(qlc, page) \
  ((qlc) ? NDB_TLC_PAGE_TYPES + (uint32_t)(page) : (uint32_t)(page))

/* State boundaries of read thresholds 0 to 3 of a kind, 4 bits each from
 * the low end, 0 where the kind has no such threshold */
#define NDB_KIND_BOUNDARIES(kind) \
  ((kind) == 0u ? 0x0004u : (kind) == 1u ? 0x0062u : (kind) == 2u ? 0x7531u : \
   (kind) == 3u ? 0xB641u : (kind) == 4u ? 0xD973u : (kind) == 5u ? 0xFCA5u : 0x0E82u)
#define NDB_KIND_BOUNDARY(kind, threshold) \
  ((NDB_KIND_BOUNDARIES(kind) >> (4u * (uint32_t)(threshold))) & 0xFu)

/* Read thresholds: one signed offset a threshold, threshold k in byte k of a
 * retry register and of an escalation offset word */
#define NDB_THRESHOLDS            4u
#define NDB_THRESHOLD_SHIFT(threshold) (8u * (uint32_t)(threshold))
#define NDB_THRESHOLD_MASK        0x000000FFu
#define NDB_THRESHOLD_OFFSET(word, threshold) \
  ((int8_t)(((uint32_t)(word) >> NDB_THRESHOLD_SHIFT(threshold)) & NDB_THRESHOLD_MASK))
#define NDB_KIND_THRESHOLDS(kind) \
  ((kind) == 0u ? 1u : (kind) == 1u ? 2u : (kind) == 6u ? 3u : 4u)

/* Retry table: 16 entries a page kind, one register an entry. The bytes of
 * thresholds that the kind does not have read 0 and are ignored on write. */
#define NDB_RETRY_ENTRIES         16u
#define NDB_RETRY_KIND_BYTES      64u
#define NDB_RETRY_TABLE_END       0x5C0u
#define NDB_RETRY_REG(kind, entry) \
  (NDB_RETRY_TABLE_BASE + NDB_RETRY_KIND_BYTES * (uint32_t)(kind) + 4u * (uint32_t)(entry))
#define NDB_RETRY_KIND_MASK(kind) \
  ((kind) == 0u ? 0x000000FFu : (kind) == 1u ? 0x0000FFFFu : \
   (kind) == 6u ? 0x00FFFFFFu : 0xFFFFFFFFu)

/* Reset entries: entry e has r = 0, -4, 4, -8, 8 and so on. A TLC entry
 * holds r on every threshold, a QLC entry 2 r b / 15 rounded to nearest on
 * the threshold at state boundary b (no value falls halfway). */
#define NDB_RETRY_RESET_OFFSET(entry) \
  ((int8_t)(((entry) % 2u) ? -(int)(4u * (((entry) + 1u) / 2u)) : (int)(4u * ((entry) / 2u))))
#define NDB_RETRY_RESET_MAG(kind, entry, threshold) \
  ((kind) < NDB_TLC_PAGE_TYPES ? 4u * (((entry) + 1u) / 2u) : \
   (16u * (((entry) + 1u) / 2u) * NDB_KIND_BOUNDARY((kind), (threshold)) + 15u) / 30u)
#define NDB_RETRY_RESET_BYTE(kind, entry, threshold) \
  ((uint32_t)(uint8_t)(((entry) % 2u) ? -(int)NDB_RETRY_RESET_MAG((kind), (entry), (threshold)) \
                                      : (int)NDB_RETRY_RESET_MAG((kind), (entry), (threshold))) \
   << NDB_THRESHOLD_SHIFT(threshold))
#define NDB_RETRY_RESET(kind, entry) \
  ((NDB_RETRY_RESET_BYTE((kind), (entry), 0u) | NDB_RETRY_RESET_BYTE((kind), (entry), 1u) | \
    NDB_RETRY_RESET_BYTE((kind), (entry), 2u) | NDB_RETRY_RESET_BYTE((kind), (entry), 3u)) & \
   NDB_RETRY_KIND_MASK(kind))

/* Key of a retry entry as stored, from -510 to 510 */
#define NDB_RETRY_KEY(word) \
  ((int)NDB_THRESHOLD_OFFSET((word), 0u) - (int)NDB_THRESHOLD_OFFSET((word), 1u) + \
   (int)NDB_THRESHOLD_OFFSET((word), 2u) - (int)NDB_THRESHOLD_OFFSET((word), 3u))

/* Short LLR tables (sense counts 1 to 3): 8 signed 5-bit entries, indexed by
 * the soft bin, committed with bit 8 of LLR_COMMIT clear */
#define NDB_LLR_ENTRIES           8u
#define NDB_LLR_TABLE(die, page, sense) \
  (((uint32_t)(die) * 3u + (uint32_t)(page)) * 3u + (uint32_t)(sense) - 1u)
#define NDB_LLR_REG(table, entry) \
  (NDB_LLR_TABLE_BASE + 8u * (uint32_t)(table) + 4u * ((uint32_t)(entry) / 4u))
#define NDB_LLR_SHIFT(entry)      (8u * ((uint32_t)(entry) % 4u))
#define NDB_LLR_MASK              0x1Fu

/* Wide LLR tables (sense count 4): 16 entries, four registers a table,
 * committed with bit 8 of LLR_COMMIT set */
#define NDB_LLR4_ENTRIES          16u
#define NDB_LLR4_TABLE(die, page) ((uint32_t)(die) * 3u + (uint32_t)(page))
#define NDB_LLR4_REG(table, entry) \
  (NDB_LLR_TABLE4_BASE + 16u * (uint32_t)(table) + 4u * ((uint32_t)(entry) / 4u))
#define NDB_LLR4_COMMIT(table)    (NDB_LLR_COMMIT_WIDE | (uint32_t)(table))

/* QLC LLR tables, beside the TLC ones of the same die, committed with bit 9
 * of LLR_COMMIT set. A QLC table resets to the TLC default of its sense
 * count. */
#define NDB_QLC_LLR_TABLE(die, page, sense) \
  (((uint32_t)(die) * 4u + (uint32_t)(page)) * 3u + (uint32_t)(sense) - 1u)
#define NDB_QLC_LLR_REG(table, entry) \
  (NDB_QLC_LLR_TABLE_BASE + 8u * (uint32_t)(table) + 4u * ((uint32_t)(entry) / 4u))
#define NDB_QLC_LLR_COMMIT(table) (NDB_LLR_COMMIT_QLC | (uint32_t)(table))
#define NDB_QLC_LLR_TABLE4(die, page) ((uint32_t)(die) * 4u + (uint32_t)(page))
#define NDB_QLC_LLR4_REG(table, entry) \
  (NDB_QLC_LLR_TABLE4_BASE + 16u * (uint32_t)(table) + 4u * ((uint32_t)(entry) / 4u))
#define NDB_QLC_LLR4_COMMIT(table) \
  (NDB_LLR_COMMIT_QLC | NDB_LLR_COMMIT_WIDE | (uint32_t)(table))

/* Neighbor LLR tables, one a die and page kind for each of sense counts 3
 * (16 entries, four registers) and 4 (32 entries, eight registers). Entry i
 * is the soft bin plus 8 (sense count 3) or 16 (sense count 4) times the
 * class XOR the parity of the cell. */
#define NDB_NBR_LLR_ENTRIES       16u
#define NDB_NBR_LLR4_ENTRIES      32u
#define NDB_NBR_LLR_TABLE(die, kind) ((uint32_t)(die) * NDB_PAGE_KINDS + (uint32_t)(kind))
#define NDB_NBR_LLR_INDEX(bin, flip) ((uint32_t)(bin) + 8u * (uint32_t)(flip))
#define NDB_NBR_LLR4_INDEX(bin, flip) ((uint32_t)(bin) + 16u * (uint32_t)(flip))
#define NDB_NBR_LLR_REG(table, entry) \
  (NDB_NBR_LLR_TABLE_BASE + 16u * (uint32_t)(table) + 4u * ((uint32_t)(entry) / 4u))
#define NDB_NBR_LLR4_REG(table, entry) \
  (NDB_NBR_LLR_TABLE4_BASE + 32u * (uint32_t)(table) + 4u * ((uint32_t)(entry) / 4u))
#define NDB_NBR_LLR_COMMIT(table) (NDB_LLR_COMMIT_NBR | (uint32_t)(table))
#define NDB_NBR_LLR4_COMMIT(table) \
  (NDB_LLR_COMMIT_NBR | NDB_LLR_COMMIT_WIDE | (uint32_t)(table))

/* LLR scale and reset magnitudes: one unit is 0.625 in natural-log units,
 * the sign is + for a hard bit of 0, and the magnitude takes the soft bits
 * {s3, s2, s1} of the entry. A combination that the read cannot produce
 * takes the magnitude of the outermost cell. */
#define NDB_LLR_MILLINATS_PER_UNIT 625u
#define NDB_LLR_RESET_MAG(sense, soft) \
  ((sense) == 1u ? 7u : \
   (sense) == 2u ? ((((soft) % 4u) != 0u) ? 9u : 2u) : \
   (sense) == 3u ? (((soft) % 4u) == 0u ? 2u : ((soft) % 4u) == 1u ? 5u : 12u) : \
   ((soft) == 0u ? 1u : (soft) == 1u ? 4u : (soft) == 3u ? 7u : 13u))
#define NDB_LLR_RESET(sense, entry) \
  ((int8_t)((((entry) & 1u) ? -1 : 1) * (int)NDB_LLR_RESET_MAG((sense), ((uint32_t)(entry) >> 1))))

/* Escalation ring: 64 words an entry, words 60 to 63 read 0 */
#define NDB_ESC_ENTRY_BYTES       256u
#define NDB_ESC_WORDS             60u
#define NDB_ESC_WORD(entry, word) \
  (NDB_ESC_RING_BASE + NDB_ESC_ENTRY_BYTES * (uint32_t)(entry) + 4u * (uint32_t)(word))

/* Escalation report word 0 */
#define NDB_ESC_W0_TAG_SHIFT      0
#define NDB_ESC_W0_TAG_MASK       0x0000FFFFu
#define NDB_ESC_W0_SLOT_SHIFT     16
#define NDB_ESC_W0_SLOT_MASK      0x003F0000u
#define NDB_ESC_W0_REASON_SHIFT   24
#define NDB_ESC_W0_REASON_MASK    0x0F000000u
#define NDB_ESC_W0_ROUNDS_SHIFT   28
#define NDB_ESC_W0_ROUNDS_MASK    0xF0000000u

/* Escalation report word 1 */
#define NDB_ESC_W1_DIE_SHIFT      0
#define NDB_ESC_W1_DIE_MASK       0x0000000Fu
#define NDB_ESC_W1_PAGE_SHIFT     4
#define NDB_ESC_W1_PAGE_MASK      0x00000030u
#define NDB_ESC_W1_CW_SHIFT       6
#define NDB_ESC_W1_CW_MASK        0x000000C0u
#define NDB_ESC_W1_REBUILD_SHIFT  8
#define NDB_ESC_W1_REBUILD_MASK   0x00000100u
#define NDB_ESC_W1_CELL_SHIFT     9
#define NDB_ESC_W1_CELL           0x00000200u
#define NDB_ESC_W1_PARITY_SHIFT   12
#define NDB_ESC_W1_PARITY_MASK    0x0000F000u
#define NDB_ESC_W1_STRIPE_SHIFT   16
#define NDB_ESC_W1_STRIPE_MASK    0xFFFF0000u

/* Escalation report words 2 to 11 */
#define NDB_ESC_W2_ROW_MASK       0x00FFFFFFu
#define NDB_ESC_WORD_LBA_LO       3u
#define NDB_ESC_WORD_LBA_HI       4u
#define NDB_ESC_WORD_APP          5u
#define NDB_ESC_W5_APP_TAG_SHIFT  0
#define NDB_ESC_W5_APP_TAG_MASK   0x0000FFFFu
#define NDB_ESC_W5_APP_MASK_SHIFT 16
#define NDB_ESC_W5_APP_MASK_MASK  0xFFFF0000u
#define NDB_ESC_WORD_DATA_LO      6u
#define NDB_ESC_WORD_DATA_HI      7u
#define NDB_ESC_WORD_META_LO      8u
#define NDB_ESC_WORD_META_HI      9u
#define NDB_ESC_WORD_REBUILD      10u
#define NDB_ESC_W10_PASSED_SHIFT  0
#define NDB_ESC_W10_PASSED_MASK   0x0000FFFFu
#define NDB_ESC_W10_FAILED_SHIFT  16
#define NDB_ESC_W10_FAILED_MASK   0xFFFF0000u
#define NDB_ESC_WORD_FLAGS        11u
#define NDB_ESC_W11_HIST_ERROR    0x00000001u
#define NDB_ESC_W11_RB_END_SHIFT  1
#define NDB_ESC_W11_RB_END_MASK   0x0000000Eu
#define NDB_ESC_W11_RETRIED_SHIFT 16
#define NDB_ESC_W11_RETRIED_MASK  0xFFFF0000u

/* Rebuild end, escalation word 11 bits 3:1 */
#define NDB_RB_END_NONE           0u
#define NDB_RB_END_REBUILT        1u
#define NDB_RB_END_MEMBER_FAILED  2u
#define NDB_RB_END_BUFFER_ERROR   3u
#define NDB_RB_END_CHECK_FAILED   4u
#define NDB_RB_END_NO_MEMBERS     5u

/* Round record r occupies words 12 + 2r (bits 31:0) and 13 + 2r (bits 63:32),
 * and the offsets that round r sent word 36 + r, threshold k in byte k */
#define NDB_ESC_ROUNDS            12u
#define NDB_ESC_WORD_ROUND(round) (12u + 2u * (uint32_t)(round))
#define NDB_ESC_WORD_OFFSETS(round) (36u + (uint32_t)(round))

/* Neighbor word of round r at word 48 + r, 0 for a round that was not a
 * neighbor round. The zeros count is 0 when the neighbor plane did not
 * arrive intact. */
#define NDB_ESC_WORD_NBR(round)   (48u + (uint32_t)(round))
#define NDB_ESC_NBR_ZEROS_SHIFT   0
#define NDB_ESC_NBR_ZEROS_MASK    0x0000FFFFu
#define NDB_ESC_NBR_ROUND         0x00010000u
#define NDB_ESC_NBR_ERASED        0x00020000u

/* Escalation reasons */
#define NDB_ESC_LADDER_DONE       1u
#define NDB_ESC_HOST_WRITE_ERR    2u
#define NDB_ESC_OUT_DP_ERR        3u
#define NDB_ESC_REBUILD_FAILED    4u
#define NDB_ESC_DESC_ERR          5u
#define NDB_ESC_PAGE_TYPE         6u

/* Round record fields, as shifts and masks of the 64-bit record. The entry
 * of a soft read is that of the best round, and bits 7:4 read 0. */
#define NDB_REC_ENTRY_SHIFT       0
#define NDB_REC_ENTRY_MASK        0x000000000000000Full
#define NDB_REC_SENSE_SHIFT       8
#define NDB_REC_SENSE_MASK        0x0000000000000700ull
#define NDB_REC_XFER_SHIFT        11
#define NDB_REC_XFER_MASK         0x0000000000007800ull
#define NDB_REC_ONES_SHIFT        15
#define NDB_REC_ONES_MASK         0x000000007FFF8000ull
#define NDB_REC_ITER_SHIFT        31
#define NDB_REC_ITER_MASK         0x0000001F80000000ull
#define NDB_REC_SYND_SHIFT        37
#define NDB_REC_SYND_MASK         0x0001FFE000000000ull
#define NDB_REC_CONVERGED_SHIFT   49
#define NDB_REC_CONVERGED_MASK    0x0002000000000000ull
#define NDB_REC_CHECK_SHIFT       50
#define NDB_REC_CHECK_MASK        0x001C000000000000ull
#define NDB_REC_ERASED_SHIFT      53
#define NDB_REC_ERASED_MASK       0x0020000000000000ull
#define NDB_REC_VALID_SHIFT       54
#define NDB_REC_VALID_MASK        0x0040000000000000ull

/* Transfer status of a round record */
#define NDB_XFER_OK               1u
#define NDB_XFER_CRC_ERR          2u
#define NDB_XFER_FRAME_ERR        3u
#define NDB_XFER_LEVEL_ERR        4u
#define NDB_XFER_DUP_PLANE        5u
#define NDB_XFER_NAND_ERR         6u
#define NDB_XFER_TIMEOUT          7u
#define NDB_XFER_DP_ERR           8u
#define NDB_XFER_ERASED           9u

/* Check result of a round record */
#define NDB_CHK_NONE              0u
#define NDB_CHK_PASS              1u
#define NDB_CHK_DP_ERR            2u
#define NDB_CHK_CRC_FAIL          3u
#define NDB_CHK_GUARD_FAIL        4u
#define NDB_CHK_REF_TAG_FAIL      5u
#define NDB_CHK_APP_TAG_FAIL      6u

#endif /* NDB_REGS_H */
