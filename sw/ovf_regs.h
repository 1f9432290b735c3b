#ifndef OVF_REGS_H
#define OVF_REGS_H

#include <stdint.h>

/* PAGES */
#define OVF_GLOBAL_PAGE             0x0000u
#define OVF_CLIENT_PAGE(c)          (0x1000u * ((c) + 1u))

/* GLOBAL PAGE */
#define OVF_ID                      0x000u
#define OVF_SIZES                   0x004u
#define OVF_SIZES2                  0x008u
#define OVF_ENABLE                  0x00Cu
#define OVF_QUANTUM                 0x010u
#define OVF_FAULT                   0x014u
#define OVF_COMMIT                  0x018u
#define OVF_WEIGHT(c)               (0x020u + 4u * (c))
#define OVF_STAGE(c)                (0x100u + 0x20u * (c))
#define OVF_ACTIVE(c)               (0x200u + 0x20u * (c))

#define OVF_ID_VALUE                0x4F564601u
#define OVF_SIZES_CLIENTS(v)        ((v) & 0xFu)
#define OVF_SIZES_LANES(v)          (((v) >> 8) & 0xFFu)
#define OVF_SIZES2_TRACKS(v)        ((v) & 0xFFFFu)
#define OVF_SIZES2_DETECTIONS(v)    (((v) >> 16) & 0xFFFFu)

/* Partition block, at OVF_STAGE(c) and OVF_ACTIVE(c) */
#define OVF_PART_TRACK_FIRST        0x00u
#define OVF_PART_TRACK_LAST         0x04u
#define OVF_PART_BASE_LO            0x08u
#define OVF_PART_BASE_HI            0x0Cu
#define OVF_PART_LIMIT_LO           0x10u
#define OVF_PART_LIMIT_HI           0x14u

/* CLIENT PAGE */
#define OVF_CTRL                    0x000u
#define OVF_STATUS                  0x004u
#define OVF_DESC_LO                 0x008u
#define OVF_DESC_HI                 0x00Cu
#define OVF_COMPL(w)                (0x010u + 4u * (w))
#define OVF_COMPL_POP               0x028u
#define OVF_IRQ_STATUS              0x02Cu
#define OVF_IRQ_ENABLE              0x030u
#define OVF_ENGINE_CYCLES           0x034u
#define OVF_FRAMES                  0x038u
#define OVF_REFUSED                 0x03Cu
#define OVF_VAR_RANGE               0x040u
#define OVF_VAR_AZIMUTH             0x044u
#define OVF_VAR_DOPPLER             0x048u
#define OVF_Q                       0x04Cu
#define OVF_GAMMA                   0x050u
#define OVF_P0_POS                  0x054u
#define OVF_P0_VEL                  0x058u
#define OVF_P0_ACC                  0x05Cu
#define OVF_R_MIN                   0x060u
#define OVF_R_MAX                   0x064u
#define OVF_MNK                     0x068u

#define OVF_CTRL_ENABLE             (1u << 0)
#define OVF_CTRL_SOFT_RESET         (1u << 1)
#define OVF_STATUS_FRAME_BUSY       (1u << 0)
#define OVF_STATUS_RESET_BUSY       (1u << 1)
#define OVF_STATUS_DESC_LEVEL(v)    (((v) >> 4) & 0x7u)
#define OVF_STATUS_COMPL_LEVEL(v)   (((v) >> 8) & 0x7u)
#define OVF_STATUS_IRQ              (1u << 12)
#define OVF_IRQ_COMPLETION          (1u << 0)
#define OVF_MNK_VALUE(m, n, k)      (((m) & 0xFu) | (((n) & 0xFu) << 4) | (((k) & 0xFu) << 8))

/* COMPLETION ENTRY */
#define OVF_COMPL_WORDS             6u
#define OVF_COMPL1_STATUS(v)        ((v) & 0xFu)
#define OVF_COMPL1_DET_READ_ERROR   (1u << 8)
#define OVF_COMPL1_OUT_WRITE_ERROR  (1u << 9)
#define OVF_COMPL1_OUT_OVERFLOW     (1u << 10)
#define OVF_COMPL1_VALID            (1u << 31)

enum ovf_status {
  OVF_STATUS_OK          = 0,
  OVF_STATUS_ABORTED     = 1,
  OVF_STATUS_DESC_ERROR  = 2,
  OVF_STATUS_PARAM_ERROR = 3,
  OVF_STATUS_BUDGET      = 4,
  OVF_STATUS_PART_FAULT  = 5
};

/* MEMORY FORMATS */
#define OVF_DESC_MAGIC              0x4F560001u
#define OVF_DESC_ALIGN              64u
#define OVF_DET_ALIGN               16u
#define OVF_RECORD_ALIGN            128u
#define OVF_NO_DETECTION            0xFFFFFFFFu

struct ovf_descriptor {
  uint32_t magic;
  uint32_t tag;
  uint32_t det_lo;
  uint32_t det_hi;
  uint32_t det_count;
  uint32_t out_capacity;
  uint32_t out_lo;
  uint32_t out_hi;
  float    dt;
  float    cos_psi;
  float    sin_psi;
  float    tx;
  float    ty;
  float    ex;
  float    ey;
  uint32_t budget;
};

struct ovf_detection {
  float    range;
  float    azimuth;
  float    doppler;
  uint32_t reserved;
};

enum ovf_track_state {
  OVF_TRACK_TENTATIVE = 1,
  OVF_TRACK_CONFIRMED = 2
};

struct ovf_record {
  uint32_t id;
  uint32_t status;
  uint32_t det;
  float    dist;
  float    state[6];
  float    cov[21];
  uint32_t reserved;
};

#define OVF_RECORD_STATE(v)         ((v) & 0x3u)
#define OVF_RECORD_HISTORY(v)       (((v) >> 8) & 0xFFu)
#define OVF_RECORD_MISSES(v)        (((v) >> 16) & 0xFFu)
#define OVF_RECORD_AGE(v)           (((v) >> 24) & 0xFFu)

_Static_assert(sizeof(struct ovf_descriptor) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct ovf_detection) == 16, "detection is 16 bytes");
_Static_assert(sizeof(struct ovf_record) == 128, "record is 128 bytes");

#endif
