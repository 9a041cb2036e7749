/* Cleat-ZFBF register map, as software sees it on the APB port. */
#ifndef CZF_REGS_H
#define CZF_REGS_H

#include <stdint.h>

/* Register offsets */
#define CZF_ID                      0x00000u
#define CZF_VERSION                 0x00004u
#define CZF_CTRL                    0x00008u
#define CZF_STATUS                  0x0000cu
#define CZF_IRQ_STATUS              0x00010u
#define CZF_IRQ_ENABLE              0x00014u
#define CZF_FAULT                   0x00018u
#define CZF_CSI_MAX_AGE             0x0001cu
#define CZF_TONE_SHIFT              0x00020u
#define CZF_COUNT_MUTED             0x00024u
#define CZF_COUNT_TONE_SAT          0x00028u
#define CZF_COUNT_TONE_RANGE        0x0002cu
#define CZF_COUNT_SLOT_DELAY        0x00030u
#define CZF_COUNT_TXV_REFUSED       0x00034u
#define CZF_JOB_MODE                0x00100u
#define CZF_JOB_GROUPS              0x00104u
#define CZF_JOB_LAMBDA              0x00108u
#define CZF_JOB_THRESHOLD           0x0010cu
#define CZF_JOB_GAIN                0x00110u
#define CZF_JOB_ID                  0x00114u
#define CZF_DOORBELL                0x00118u
#define CZF_JOB_SEL                 0x0011cu
/* Antennas 0 to 7 from 0x120, and 8 to 15 from 0x260 */
#define CZF_JOB_ANT_LIMIT(p) \
  ((p) < 8u ? 0x00120u + 4u * (p) : 0x00260u + 4u * ((p) - 8u))
#define CZF_USER_ADDR_LO(u)         (0x00140u + 16u * (u))
#define CZF_USER_ADDR_HI(u)         (0x00144u + 16u * (u))
#define CZF_USER_LEN(u)             (0x00148u + 16u * (u))
#define CZF_USER_CFG(u)             (0x0014cu + 16u * (u))
#define CZF_RESULT_INFO             0x001c0u
#define CZF_RESULT_WEIGHT_SAT       0x001c4u
#define CZF_RESULT_CYCLES_DOORBELL  0x001c8u
#define CZF_RESULT_CYCLES_DISPATCH  0x001ccu
#define CZF_RESULT_SLOT_DELAY       0x001d0u
#define CZF_RESULT_POP              0x001d4u
#define CZF_RESULT_LIMITED          0x001d8u
#define CZF_RESULT_SEL              0x001dcu
#define CZF_RESULT_SEL_ORDER0       0x001e0u
#define CZF_RESULT_SEL_ORDER1       0x001e4u
#define CZF_LAYOUT_CFG(l)           (0x00200u + 8u * (l))
#define CZF_LAYOUT_GROUP_BITS(l)    (0x00204u + 8u * (l))
#define CZF_JOB_ANT_HI              0x00240u
#define CZF_SEL_ADDR_LO(c)          (0x00400u + 16u * (c))
#define CZF_SEL_ADDR_HI(c)          (0x00404u + 16u * (c))
#define CZF_SEL_LEN(c)              (0x00408u + 16u * (c))
#define CZF_SEL_CFG(c)              (0x0040cu + 16u * (c))
#define CZF_SEL_SAMPLE(i)           (0x00600u + 4u * (i))
#define CZF_SEL_ALPHA2              0x00640u
#define CZF_SEL_MIN_METRIC          0x00644u
#define CZF_DESC_WORD(l, j)         (0x01000u + 128u * (l) + 4u * (j))
#define CZF_DESC_WORD_HI(l, j)      (0x01400u + 128u * (l) + 4u * (j))
#define CZF_TMAP_ENTRY(s, t)        (0x10000u + 0x4000u * (s) + 4u * (t))

#define CZF_ID_VALUE                0x435a4642u
#define CZF_VERSION_VALUE           0x00020001u

/* CTRL commands */
#define CZF_CTRL_ABORT              (1u << 0)
#define CZF_CTRL_FLUSH              (1u << 1)
#define CZF_CTRL_CANCEL_COMMIT      (1u << 2)
#define CZF_CTRL_RELEASE(b)         (1u << (3 + (b)))

/* STATUS fields */
#define CZF_STATUS_QUEUED(v)        ((v) & 0x7u)
#define CZF_STATUS_BUSY             (1u << 3)
#define CZF_STATUS_RESULTS(v)       (((v) >> 4) & 0x7u)
#define CZF_STATUS_BANK_STATE(v, b) (((v) >> (8 + 2 * (b))) & 0x3u)
#define CZF_STATUS_ACTIVE_BANK(v)   (((v) >> 12) & 0x1u)
#define CZF_STATUS_PENDING(v)       (((v) >> 13) & 0x3u)
#define CZF_STATUS_MUTED            (1u << 15)
#define CZF_STATUS_READS_OWED       (1u << 16)

enum czf_bank_state {
  CZF_BANK_EMPTY = 0,
  CZF_BANK_WRITING = 1,
  CZF_BANK_READY = 2,
  CZF_BANK_USED = 3
};

/* IRQ bits */
#define CZF_IRQ_JOB_DONE            (1u << 0)
#define CZF_IRQ_FAULT               (1u << 1)

/* FAULT bits */
#define CZF_FAULT_DOORBELL_FULL     (1u << 0)
#define CZF_FAULT_LOCKED_WRITE      (1u << 1)
#define CZF_FAULT_APB_DECODE        (1u << 2)
#define CZF_FAULT_ACTIVE_WRITE      (1u << 3)
#define CZF_FAULT_PPDU_MUTED        (1u << 4)
#define CZF_FAULT_TONE_RANGE        (1u << 5)
#define CZF_FAULT_TONE_SAT          (1u << 6)
#define CZF_FAULT_WEIGHT_SAT        (1u << 7)
#define CZF_FAULT_SLOT_DELAY        (1u << 8)
#define CZF_FAULT_TXV_REFUSED       (1u << 9)
#define CZF_FAULT_AXI_ERROR         (1u << 10)
#define CZF_FAULT_JOB_ERROR         (1u << 11)
#define CZF_FAULT_SINGULAR          (1u << 12)
#define CZF_FAULT_BAD_ENTRY         (1u << 13)

/* JOB_MODE fields, with antennas 0 to 7 of the mask */
#define CZF_JOB_MODE_VALUE(mask, users, su, frob, slot, nfft, ng) \
  (((uint32_t)(mask) & 0xffu) | ((((uint32_t)(users) - 1u) & 0x7u) << 8) | \
   (((uint32_t)(su) & 1u) << 12) | (((uint32_t)(frob) & 1u) << 13) | \
   (((uint32_t)(slot) & 0x3u) << 16) | (((uint32_t)(nfft) & 0x7u) << 20) | \
   (((uint32_t)(ng) & 0x7u) << 24))
/* MMSE: the lambda of each stream from its SNR code, scaled by JOB_LAMBDA */
#define CZF_JOB_MODE_MMSE           (1u << 14)
/* Limit: each group scaled so that no antenna of the mask passes its JOB_ANT_LIMIT */
#define CZF_JOB_MODE_LIMIT          (1u << 15)
/* JOB_ANT_HI: antennas 8 to 15 of a 16-bit mask, so that both registers can take the same mask */
#define CZF_JOB_ANT_HI_VALUE(mask)  (((uint32_t)(mask) >> 8) & 0xffu)
/* Jobs and selection jobs take 1 to 16 antennas */
#define CZF_JOB_ANT_MAX             16u
/* Select: a selection job over the candidates of the selection table, parameters in JOB_SEL */
#define CZF_JOB_MODE_SELECT         (1u << 18)

/* JOB_SEL fields: candidates 1 to 32, sample groups 1 to 16, most users and streams chosen 1 to 8 */
#define CZF_JOB_SEL_VALUE(cands, samples, users, streams, snr) \
  ((((uint32_t)(cands) - 1u) & 0x1fu) | ((((uint32_t)(samples) - 1u) & 0xfu) << 8) | \
   ((((uint32_t)(users) - 1u) & 0x7u) << 16) | ((((uint32_t)(streams) - 1u) & 0x7u) << 20) | \
   (((uint32_t)(snr) & 1u) << 24))

/* JOB_ANT_LIMIT: a power as a float, positive for every antenna of a limited job's mask */
#define CZF_JOB_ANT_LIMIT_MASK      0x01ffffffu
#define CZF_JOB_ANT_LIMIT_ONE       0x007f0000u

enum czf_nfft { CZF_NFFT_256 = 0, CZF_NFFT_512, CZF_NFFT_1024, CZF_NFFT_2048, CZF_NFFT_4096 };
enum czf_ng { CZF_NG_1 = 0, CZF_NG_2, CZF_NG_4, CZF_NG_8, CZF_NG_16 };

/* USER_CFG fields */
#define CZF_USER_CFG_VALUE(layout, nc) \
  (((uint32_t)(layout) & 0x7u) | ((((uint32_t)(nc) - 1u) & 0x3u) << 4))

/* RESULT_INFO fields */
#define CZF_RESULT_TAG(v)           ((v) & 0xffu)
#define CZF_RESULT_STATUS(v)        (((v) >> 8) & 0xfu)
#define CZF_RESULT_BANK(v)          (((v) >> 12) & 0x1u)
#define CZF_RESULT_VALID            (1u << 13)
#define CZF_RESULT_OVERFLOW         (1u << 14)
#define CZF_RESULT_SINGULAR(v)      (((v) >> 16) & 0x7ffu)

/* RESULT_LIMITED field: words written for groups that the power limits scaled */
#define CZF_RESULT_LIMITED_COUNT(v) ((v) & 0x7ffu)

/* RESULT_SEL fields, and candidate k (0 to 3) of an order word, in the order of choice */
#define CZF_RESULT_SEL_USERS(v)     ((v) & 0xfu)
#define CZF_RESULT_SEL_STREAMS(v)   (((v) >> 8) & 0xfu)
#define CZF_RESULT_SEL_CAND(v, k)   (((v) >> (8 * (k))) & 0x1fu)

enum czf_job_status {
  CZF_JOB_OK = 0,
  CZF_JOB_AXI_ERROR = 1,
  CZF_JOB_SHORT_REPORT = 2,
  CZF_JOB_STALE = 3,
  CZF_JOB_BAD_LAYOUT = 4,
  CZF_JOB_BAD_MODE = 5,
  CZF_JOB_ABORTED = 6
};

/* LAYOUT_CFG fields: 1 to 128 fields, 0 to 1,024 header bits */
#define CZF_LAYOUT_CFG_VALUE(fields, header_bits) \
  (((uint32_t)(fields) & 0xffu) | (((uint32_t)(header_bits) & 0x7ffu) << 16))

/* LAYOUT_GROUP_BITS fields: group bits, header bit of the first SNR code, SNR mode */
#define CZF_LAYOUT_GROUP_BITS_VALUE(group_bits, snr_pos, snr_mode) \
  (((uint32_t)(group_bits) & 0x7ffu) | (((uint32_t)(snr_pos) & 0x3ffu) << 16) | \
   (((uint32_t)(snr_mode) & 0x3u) << 28))
#define CZF_LAYOUT_SNR_POS(v)       (((v) >> 16) & 0x3ffu)
#define CZF_LAYOUT_SNR_MODE(v)      (((v) >> 28) & 0x3u)

enum czf_snr_mode {
  CZF_SNR_NONE = 0,
  CZF_SNR_USER = 1,   /* one code for all of the user's streams */
  CZF_SNR_STREAM = 2, /* one code per stream */
  CZF_SNR_RESERVED = 3
};

/* Selection table: SEL_CFG as USER_CFG, sample groups 0 to 1,023, thresholds as floats */
#define CZF_SEL_CFG_VALUE(layout, nc) CZF_USER_CFG_VALUE(layout, nc)
#define CZF_SEL_SAMPLE_MASK         0x3ffu
#define CZF_SEL_FLOAT_MASK          0x01ffffffu
#define CZF_SEL_ALPHA2_RESET        0x007e0000u

/* Descriptor entry: row bits 2:0 in 9:7 and row bit 3 in bit 3, which release 1.x wrote as 0.
   phi needs col <= row <= 14, psi col < row <= 15. */
enum czf_field_type { CZF_FIELD_PHI = 0, CZF_FIELD_PSI = 1, CZF_FIELD_SKIP = 2 };
#define CZF_DESC_ENTRY(type, width, row, col) \
  ((uint16_t)((((uint32_t)(type) & 0x3u) << 14) | ((((uint32_t)(width) - 1u) & 0xfu) << 10) | \
              (((uint32_t)(row) & 0x7u) << 7) | ((((uint32_t)(row) >> 3) & 1u) << 3) | \
              (((uint32_t)(col) & 0x7u) << 4)))
#define CZF_DESC_ROW(e) \
  ((((uint32_t)(e) >> 7) & 0x7u) | ((((uint32_t)(e) >> 3) & 1u) << 3))
/* Pair n (0 to 63), entries 2n and 2n + 1, in the first or second window */
#define CZF_DESC_PAIR(l, n) \
  ((n) < 32u ? CZF_DESC_WORD(l, n) : CZF_DESC_WORD_HI(l, (n) - 32u))

/* Tone-map entry */
#define CZF_TMAP_VALUE(occupied, group) \
  ((((uint32_t)(occupied) & 1u) << 11) | ((uint32_t)(group) & 0x3ffu))
/* Interpolated entry: alpha / 256 of the way from group to group + 1 */
#define CZF_TMAP_VALUE_ALPHA(occupied, group, alpha) \
  (CZF_TMAP_VALUE(occupied, group) | (((uint32_t)(alpha) & 0xffu) << 16))

/* TX-vector response codes */
enum czf_txv_code {
  CZF_TXV_OK = 0,
  CZF_TXV_BUSY = 1,
  CZF_TXV_EMPTY = 2,
  CZF_TXV_STALE = 3,
  CZF_TXV_MODE = 4,
  CZF_TXV_MALFORMED = 5,
  CZF_TXV_FULL = 6
};

#endif
