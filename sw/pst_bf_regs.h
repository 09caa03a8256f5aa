/* Pomfret-STE beamformer register map */
#ifndef PST_BF_REGS_H
#define PST_BF_REGS_H

#include <stdint.h>

/* Register offsets */
#define PST_BF_REG_ID                   0x000u
#define PST_BF_REG_CONFIG               0x004u
#define PST_BF_REG_CONTROL              0x008u
#define PST_BF_REG_STATUS               0x00Cu
#define PST_BF_REG_IRQ_STATUS           0x010u
#define PST_BF_REG_IRQ_ENABLE           0x014u
#define PST_BF_REG_COMPLETION           0x018u
#define PST_BF_REG_COMPLETION_OVERFLOW  0x01Cu
#define PST_BF_REG_COMPLETION_SATURATED 0x020u
#define PST_BF_REG_CH_BASE_LO           0x040u
#define PST_BF_REG_CH_BASE_HI           0x044u
#define PST_BF_REG_CH_PITCH             0x048u
#define PST_BF_REG_ANGLE_STRIDE         0x04Cu
#define PST_BF_REG_RECORD_SAMPLES       0x050u
#define PST_BF_REG_OUT_BASE_LO          0x054u
#define PST_BF_REG_OUT_BASE_HI          0x058u
#define PST_BF_REG_OUT_PITCH            0x05Cu
#define PST_BF_REG_LINES                0x060u
#define PST_BF_REG_SAMPLES              0x064u
#define PST_BF_REG_ANGLES               0x068u
#define PST_BF_REG_WINDOW               0x06Cu
#define PST_BF_REG_SHIFT                0x070u
#define PST_BF_REG_TAG                  0x074u
#define PST_BF_REG_ELEM_PITCH           0x080u
#define PST_BF_REG_LINE_PITCH           0x084u
#define PST_BF_REG_X0                   0x088u
#define PST_BF_REG_Z0                   0x08Cu
#define PST_BF_REG_FNUM                 0x090u
#define PST_BF_REG_ANGLE_TRIG(a)        (0x100u + 8u * (uint32_t)(a))
#define PST_BF_REG_ANGLE_TIME(a)        (0x104u + 8u * (uint32_t)(a))
#define PST_BF_REG_WEIGHT(i)            (0x200u + 4u * (uint32_t)(i))

/* ID */
#define PST_BF_ID_VALUE                 0x50420100u

/* CONFIG */
#define PST_BF_CONFIG_ELEMENTS_SHIFT    0u
#define PST_BF_CONFIG_ELEMENTS_MASK     0x000003FFu
#define PST_BF_CONFIG_GROUP_SHIFT       10u
#define PST_BF_CONFIG_GROUP_MASK        0x00003C00u
#define PST_BF_CONFIG_BAND_SHIFT        14u
#define PST_BF_CONFIG_BAND_MASK         0x00FFC000u
#define PST_BF_CONFIG_WINDOW_SHIFT      24u
#define PST_BF_CONFIG_WINDOW_MASK       0xFF000000u

/* CONTROL */
#define PST_BF_CONTROL_PUSH             0x00000001u
#define PST_BF_CONTROL_ABORT            0x00000002u

/* STATUS */
#define PST_BF_STATUS_BUSY              0x00000001u
#define PST_BF_STATUS_ABORTING          0x00000002u
#define PST_BF_STATUS_WAITING           0x00000004u
#define PST_BF_STATUS_JOBS_SHIFT        4u
#define PST_BF_STATUS_JOBS_MASK         0x00000070u
#define PST_BF_STATUS_DONE_SHIFT        8u
#define PST_BF_STATUS_DONE_MASK         0x00000700u
#define PST_BF_STATUS_TAG_SHIFT         16u
#define PST_BF_STATUS_TAG_MASK          0x00FF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define PST_BF_IRQ_COMPLETION           0x00000001u
#define PST_BF_IRQ_PUSH_REFUSED         0x00000002u

/* COMPLETION */
#define PST_BF_COMPLETION_TAG_MASK      0x000000FFu
#define PST_BF_COMPLETION_STATUS_SHIFT  8u
#define PST_BF_COMPLETION_STATUS_MASK   0x00000300u
#define PST_BF_COMPLETION_OVERFLOW      0x00000400u
#define PST_BF_COMPLETION_VALID         0x80000000u
#define PST_BF_COUNT_MASK               0x00FFFFFFu

/* Job status codes */
#define PST_BF_STATUS_CODE_DONE         0u
#define PST_BF_STATUS_CODE_READ_ERROR   1u
#define PST_BF_STATUS_CODE_WRITE_ERROR  2u
#define PST_BF_STATUS_CODE_ABORTED      3u

/* Field masks and limits */
#define PST_BF_BASE_HI_MASK             0x000000FFu
#define PST_BF_BASE_HI_SHIFT            32u
#define PST_BF_CHANNEL_ALIGN            32u
#define PST_BF_OUT_ALIGN                256u
#define PST_BF_RECORD_MASK              0x0000FFFFu
#define PST_BF_LINES_MASK               0x000000FFu
#define PST_BF_SAMPLES_MASK             0x00000FFFu
#define PST_BF_ANGLES_MASK              0x0000000Fu
#define PST_BF_WINDOW_MASK              0x000003FFu
#define PST_BF_SHIFT_MASK               0x0000001Fu
#define PST_BF_TAG_MASK                 0x000000FFu
#define PST_BF_ELEM_PITCH_MASK          0x000003FFu
#define PST_BF_LINE_PITCH_MASK          0x000000FFu
#define PST_BF_X0_MASK                  0x0003FFFFu
#define PST_BF_Z0_MASK                  0x0001FFFFu
#define PST_BF_FNUM_MASK                0x000000FFu
#define PST_BF_TRIG_SIN_MASK            0x0000FFFFu
#define PST_BF_TRIG_COS_SHIFT           16u
#define PST_BF_TIME_MASK                0x003FFFFFu
#define PST_BF_WEIGHT_MASK              0x00000FFFu
#define PST_BF_MAX_LINES                192u
#define PST_BF_MAX_SAMPLES              2048u
#define PST_BF_MAX_ANGLES               8u
#define PST_BF_MAX_WINDOW               512u
#define PST_BF_MAX_SHIFT                23u
#define PST_BF_MAX_LINE_PITCH           224u
#define PST_BF_MIN_Z0                   1024u
#define PST_BF_MIN_FNUM                 32u
#define PST_BF_MAX_SIN                  11207
#define PST_BF_MIN_COS                  30792
#define PST_BF_WEIGHTS                  32u
#define PST_BF_QUEUE_DEPTH              4u

/* Angle table entry from signed Q1.15 sin and cos */
static inline uint32_t pst_bf_angle_trig(int16_t sin_q15, int16_t cos_q15)
{
    return ((uint32_t)(uint16_t)cos_q15 << PST_BF_TRIG_COS_SHIFT) | (uint16_t)sin_q15;
}

#endif /* PST_BF_REGS_H */
