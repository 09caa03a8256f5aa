/* Pomfret-STE register map */
#ifndef PST_REGS_H
#define PST_REGS_H

#include <stdint.h>

/* Register offsets */
#define PST_REG_ID              0x00u
#define PST_REG_CONFIG          0x04u
#define PST_REG_REF_BASE_LO     0x10u
#define PST_REG_REF_BASE_HI     0x14u
#define PST_REG_SEARCH_BASE_LO  0x18u
#define PST_REG_SEARCH_BASE_HI  0x1Cu
#define PST_REG_OUT_BASE_LO     0x20u
#define PST_REG_OUT_BASE_HI     0x24u
#define PST_REG_PITCH           0x28u
#define PST_REG_LINES           0x2Cu
#define PST_REG_SAMPLES         0x30u
#define PST_REG_THRESHOLD       0x34u
#define PST_REG_TAG             0x38u
#define PST_REG_PUSH            0x40u
#define PST_REG_COMPLETION      0x44u
#define PST_REG_LEVELS          0x48u
#define PST_REG_STATUS          0x4Cu
#define PST_REG_RECORDS         0x50u
#define PST_REG_IRQ_STATUS      0x54u
#define PST_REG_IRQ_ENABLE      0x58u

/* ID */
#define PST_ID_VALUE            0x50530100u

/* CONFIG */
#define PST_CONFIG_ROWS_SHIFT           0u
#define PST_CONFIG_ROWS_MASK            0x000000FFu
#define PST_CONFIG_COLS_SHIFT           8u
#define PST_CONFIG_COLS_MASK            0x0000FF00u
#define PST_CONFIG_KERNEL_SAMPLES_SHIFT 16u
#define PST_CONFIG_KERNEL_SAMPLES_MASK  0x00FF0000u
#define PST_CONFIG_KERNEL_LINES_SHIFT   24u
#define PST_CONFIG_KERNEL_LINES_MASK    0xFF000000u

/* Staging fields */
#define PST_BASE_HI_MASK        0x000000FFu
#define PST_BASE_HI_SHIFT       32u
#define PST_LINES_MASK          0x000000FFu
#define PST_SAMPLES_MASK        0x00000FFFu
#define PST_THRESHOLD_MASK      0x0000FFFFu
#define PST_TAG_MASK            0x000000FFu

/* COMPLETION */
#define PST_COMPLETION_TAG_SHIFT    0u
#define PST_COMPLETION_TAG_MASK     0x000000FFu
#define PST_COMPLETION_STATUS_SHIFT 8u
#define PST_COMPLETION_STATUS_MASK  0x00000300u
#define PST_COMPLETION_VALID        0x80000000u

/* Job status codes */
#define PST_JOB_DONE            0u
#define PST_JOB_READ_ERROR      1u
#define PST_JOB_WRITE_ERROR     2u

/* LEVELS */
#define PST_LEVELS_JOBS_SHIFT   0u
#define PST_LEVELS_JOBS_MASK    0x0000000Fu
#define PST_LEVELS_DONE_SHIFT   8u
#define PST_LEVELS_DONE_MASK    0x00000F00u

/* STATUS */
#define PST_STATUS_BUSY             0x00000001u
#define PST_STATUS_ABORTING         0x00000002u
#define PST_STATUS_ACTIVE_TAG_SHIFT 8u
#define PST_STATUS_ACTIVE_TAG_MASK  0x0000FF00u

/* RECORDS */
#define PST_RECORDS_MASK        0x00003FFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define PST_IRQ_COMPLETION_PENDING  0x00000001u
#define PST_IRQ_JOB_ABORTED         0x00000002u
#define PST_IRQ_PUSH_REFUSED        0x00000004u
#define PST_IRQ_ALL                 0x00000007u

/* Queue depths */
#define PST_JOB_QUEUE_DEPTH     8u
#define PST_DONE_QUEUE_DEPTH    8u

/* Job parameter limits */
#define PST_BASE_ALIGN          256u
#define PST_PITCH_ALIGN         256u
#define PST_LINES_MIN           1u
#define PST_LINES_MAX           192u
#define PST_SAMPLES_MIN         16u
#define PST_SAMPLES_MAX         2048u
#define PST_SAMPLES_STEP        16u
#define PST_ADDR_BITS           40u

/* Record written per point, at out_base + 8 * raster index */
#define PST_RECORD_BYTES                8u
#define PST_RECORD_AXIAL_SHIFT          0u
#define PST_RECORD_AXIAL_MASK           0x000000000000FFFFull
#define PST_RECORD_LATERAL_SHIFT        16u
#define PST_RECORD_LATERAL_MASK         0x00000000FFFF0000ull
#define PST_RECORD_NCC_SHIFT            32u
#define PST_RECORD_NCC_MASK             0x0000FFFF00000000ull
#define PST_RECORD_VALID                (1ull << 48)
#define PST_RECORD_AXIAL_EDGE           (1ull << 49)
#define PST_RECORD_LATERAL_EDGE         (1ull << 50)
#define PST_RECORD_ZERO_ENERGY          (1ull << 51)
#define PST_RECORD_OUT_OF_FRAME         (1ull << 52)
#define PST_RECORD_DISP_FRAC_BITS       10u
#define PST_RECORD_NCC_FRAC_BITS        15u

/* A job as staged in REF_BASE_LO to TAG */
struct pst_job {
    uint64_t ref_base;
    uint64_t search_base;
    uint64_t out_base;
    uint32_t pitch;
    uint8_t lines;
    uint16_t samples;
    int16_t threshold;
    uint8_t tag;
};

#endif /* PST_REGS_H */
