/* Pocono-MIMO detector registers */

#ifndef PMD_REGS_H
#define PMD_REGS_H

/* Register offsets */
#define PMD_ID                    0x000u
#define PMD_BUILD                 0x004u
#define PMD_CTRL                  0x008u
#define PMD_STATUS                0x00Cu
#define PMD_IRQ_ENABLE            0x010u
#define PMD_IRQ_STATUS            0x014u
#define PMD_IRQ_CLEAR             0x018u
#define PMD_VERSION               0x01Cu
#define PMD_JOB_WORD(n)           (0x020u + 4u * (n))
#define PMD_JOB_SUBMIT            0x060u
#define PMD_ABORT                 0x064u
#define PMD_ABORT_STATUS          0x068u
#define PMD_COMPLETION            0x070u
#define PMD_COMPLETION_LEVEL      0x074u
#define PMD_FAULT_CAPTURE         0x080u
#define PMD_FAULT_COUNT(code)     (0x0C0u + 4u * (code))
#define PMD_STAT_GROUPS_LMMSE     0x100u
#define PMD_STAT_GROUPS_KBEST     0x104u
#define PMD_STAT_RES              0x108u
#define PMD_STAT_JOBS             0x10Cu
#define PMD_STAT_CLEAR            0x110u
#define PMD_THRESHOLD(bank, mod)  (0x200u + 0x20u * (bank) + 8u * (mod))
#define PMD_LABEL_AXIS(bank, mod) (0x300u + 0x20u * (bank) + 8u * (mod))
#define PMD_LABEL_MAP(bank, mod)  (0x304u + 0x20u * (bank) + 8u * (mod))

/* CPE only; these read zero with an error in the handset */
#define PMD_RING_BASE_LO          0x400u
#define PMD_RING_BASE_HI          0x404u
#define PMD_RING_SIZE             0x408u
#define PMD_RING_HEAD             0x40Cu
#define PMD_RING_TAIL             0x410u
#define PMD_RING_CTRL             0x414u

/* ID, BUILD and VERSION */
#define PMD_ID_VALUE              0x504D4401u
#define PMD_BUILD_NR_SHIFT        0u
#define PMD_BUILD_NR_MASK         0x0000000Fu
#define PMD_BUILD_LAYERS_SHIFT    4u
#define PMD_BUILD_LAYERS_MASK     0x000000F0u
#define PMD_BUILD_SLOTS_SHIFT     8u
#define PMD_BUILD_SLOTS_MASK      0x00000700u
#define PMD_BUILD_LOG2_CONTEXTS_SHIFT 12u
#define PMD_BUILD_LOG2_CONTEXTS_MASK 0x0000F000u
#define PMD_BUILD_CPE             0x00010000u
#define PMD_VERSION_MINOR_SHIFT   0u
#define PMD_VERSION_MINOR_MASK    0x000000FFu
#define PMD_VERSION_MAJOR_SHIFT   8u
#define PMD_VERSION_MAJOR_MASK    0x0000FF00u

/* CTRL */
#define PMD_CTRL_KBEST_CLK_FORCE  0x00000001u
#define PMD_CTRL_RING_ENABLE      0x00000002u

/* STATUS */
#define PMD_STATUS_SUBMIT_OVERFLOW 0x00000001u
#define PMD_STATUS_SLOTS_SHIFT    4u
#define PMD_STATUS_SLOTS_MASK     0x00000070u
#define PMD_STATUS_INGEST_BUSY    0x00001000u

/* IRQ_ENABLE, IRQ_STATUS and IRQ_CLEAR */
#define PMD_IRQ_COMPLETION        0x00000001u
#define PMD_IRQ_FAULT             0x00000002u
#define PMD_IRQ_RING_HALT         0x00000004u
#define PMD_IRQ_SUBMIT_OVERFLOW   0x00000008u

/* JOB_SUBMIT and ABORT */
#define PMD_JOB_SUBMIT_GO         0x00000001u
#define PMD_ABORT_JOB_ID_MASK     0x000000FFu

/* ABORT_STATUS */
#define PMD_ABORT_STATUS_DONE     0x00000001u
#define PMD_ABORT_STATUS_FOUND    0x00000002u
#define PMD_ABORT_STATUS_ID_SHIFT 8u
#define PMD_ABORT_STATUS_ID_MASK  0x0000FF00u

/* COMPLETION, popped by a read */
#define PMD_COMPLETION_VALID      0x00000001u
#define PMD_COMPLETION_CODE_SHIFT 4u
#define PMD_COMPLETION_CODE_MASK  0x000000F0u
#define PMD_COMPLETION_ID_SHIFT   8u
#define PMD_COMPLETION_ID_MASK    0x0000FF00u
#define PMD_COMPLETION_BAD_SHIFT  16u
#define PMD_COMPLETION_BAD_MASK   0xFFFF0000u
#define PMD_COMPLETION_LEVEL_MASK 0x00000007u

/* FAULT_CAPTURE and FAULT_COUNT */
#define PMD_FAULT_VALID           0x00000001u
#define PMD_FAULT_CODE_SHIFT      4u
#define PMD_FAULT_CODE_MASK       0x000000F0u
#define PMD_FAULT_ID_SHIFT        8u
#define PMD_FAULT_ID_MASK         0x0000FF00u
#define PMD_FAULT_GROUP_SHIFT     16u
#define PMD_FAULT_GROUP_MASK      0xFFFF0000u
#define PMD_FAULT_COUNT_MASK      0x0000FFFFu

/* STAT_CLEAR */
#define PMD_STAT_CLEAR_GO         0x00000001u

/* Ring registers */
#define PMD_RING_BASE_LO_MASK     0xFFFFFFC0u
#define PMD_RING_INDEX_MASK       0x000001FFu
#define PMD_RING_CTRL_HALTED      0x00000001u
#define PMD_RING_CTRL_BUSY        0x00000002u

/* Descriptor word 0 */
#define PMD_DESC_JOB_ID_SHIFT     0u
#define PMD_DESC_JOB_ID_MASK      0x000000FFu
#define PMD_DESC_LAYERS_SHIFT     8u
#define PMD_DESC_LAYERS_MASK      0x00000F00u
#define PMD_DESC_MOD_SHIFT        12u
#define PMD_DESC_MOD_MASK         0x00003000u
#define PMD_DESC_K_SHIFT          16u
#define PMD_DESC_K_MASK           0x001F0000u
#define PMD_DESC_DET_MODE_SHIFT   24u
#define PMD_DESC_DET_MODE_MASK    0x03000000u
#define PMD_DESC_BANK             0x10000000u

/* Descriptor words 1 to 3 */
#define PMD_DESC_SIGMA_MASK       0x000FFFFFu
#define PMD_DESC_GAIN_MASK        0x00000FFFu
#define PMD_DESC_CLIP_SHIFT       16u
#define PMD_DESC_CLIP_MASK        0x007F0000u
#define PMD_DESC_RBS_MASK         0x00000007u
#define PMD_DESC_GROUPS_SHIFT     16u
#define PMD_DESC_GROUPS_MASK      0xFFFF0000u

/* Descriptor address words, CPE */
#define PMD_DESC_CHANNEL_ADDR_LO  4u
#define PMD_DESC_CHANNEL_ADDR_HI  5u
#define PMD_DESC_RE_ADDR_LO       6u
#define PMD_DESC_RE_ADDR_HI       7u
#define PMD_DESC_LLR_ADDR_LO      8u
#define PMD_DESC_LLR_ADDR_HI      9u
#define PMD_DESC_WORDS            16u

/* Modulations and detector modes */
#define PMD_MOD_QPSK              0u
#define PMD_MOD_QAM16             1u
#define PMD_MOD_QAM64             2u
#define PMD_DET_AUTO              0u
#define PMD_DET_LMMSE             1u
#define PMD_DET_KBEST             2u

/* Completion codes */
#define PMD_JOB_OK                0u
#define PMD_JOB_DESC_ERROR        1u
#define PMD_JOB_GROUP_ERROR       2u
#define PMD_JOB_ABORTED           3u
#define PMD_JOB_BUS_ERROR         4u

/* Fault codes */
#define PMD_FAULT_DESC_FIELD      1u
#define PMD_FAULT_DESC_DUP_ID     2u
#define PMD_FAULT_PKT_HEADER      3u
#define PMD_FAULT_PKT_LENGTH      4u
#define PMD_FAULT_PKT_STRAY       5u
#define PMD_FAULT_SIGMA_ZERO      6u
#define PMD_FAULT_RANK_DEFICIENT  7u
#define PMD_FAULT_ZERO_LAYER      8u
#define PMD_FAULT_INPUT_SAT       9u
#define PMD_FAULT_ABORTED         10u
#define PMD_FAULT_BUS_ERROR       11u
#define PMD_FAULT_RING_FETCH      12u

/* Group status word, as written to memory in the CPE */
#define PMD_GROUP_CODE_SHIFT      0u
#define PMD_GROUP_CODE_MASK       0x000000000000000Full
#define PMD_GROUP_FLAGS_SHIFT     8u
#define PMD_GROUP_FLAGS_MASK      0x000000000000FF00ull
#define PMD_GROUP_ID_SHIFT        16u
#define PMD_GROUP_ID_MASK         0x0000000000FF0000ull
#define PMD_GROUP_INDEX_SHIFT     24u
#define PMD_GROUP_INDEX_MASK      0x000000FFFF000000ull
#define PMD_GROUP_EXP_SHIFT       40u
#define PMD_GROUP_EXP_MASK        0x00000F0000000000ull
#define PMD_GROUP_IN_SAT_SHIFT    44u
#define PMD_GROUP_IN_SAT_MASK     0x000FF00000000000ull
#define PMD_GROUP_LLR_SAT_SHIFT   52u
#define PMD_GROUP_LLR_SAT_MASK    0xFFF0000000000000ull

/* Group status codes */
#define PMD_GROUP_OK              0u
#define PMD_GROUP_MALFORMED       1u
#define PMD_GROUP_ABORTED         2u
#define PMD_GROUP_BUS_ERROR       3u

/* Group flags */
#define PMD_FLAG_SIGMA_ZERO       0x01u
#define PMD_FLAG_RANK_DEFICIENT   0x02u
#define PMD_FLAG_ZERO_LAYER       0x04u
#define PMD_FLAG_INPUT_SAT        0x08u
#define PMD_FLAG_Y_OVERFLOW       0x10u
#define PMD_FLAG_KBEST            0x20u
#define PMD_FLAG_RECIP_SAT        0x40u
#define PMD_FLAG_LLR_SAT          0x80u

#endif /* PMD_REGS_H */
