#ifndef OVF_RDP_REGS_H
#define OVF_RDP_REGS_H

#include <stdint.h>

/* REGISTERS */
#define OVF_RDP_ID                  0x000u
#define OVF_RDP_CONFIG              0x004u
#define OVF_RDP_CTRL                0x008u
#define OVF_RDP_STATUS              0x00Cu
#define OVF_RDP_WIN_BASE_LO         0x010u
#define OVF_RDP_WIN_BASE_HI         0x014u
#define OVF_RDP_WIN_LIMIT_LO        0x018u
#define OVF_RDP_WIN_LIMIT_HI        0x01Cu
#define OVF_RDP_DESC_LO             0x020u
#define OVF_RDP_DESC_HI             0x024u
#define OVF_RDP_IRQ_STATUS          0x028u
#define OVF_RDP_IRQ_ENABLE          0x02Cu
#define OVF_RDP_FRAMES              0x030u
#define OVF_RDP_REFUSED             0x034u
#define OVF_RDP_COMPL(w)            (0x040u + 4u * (w))
#define OVF_RDP_COMPL_POP           0x05Cu
#define OVF_RDP_COEF_ADDR           0x060u
#define OVF_RDP_COEF_DATA           0x064u

#define OVF_RDP_ID_VALUE            0x4F565201u
#define OVF_RDP_CONFIG_RANGE_LOG(v)   ((v) & 0xFu)
#define OVF_RDP_CONFIG_DOPPLER_LOG(v) (((v) >> 4) & 0xFu)
#define OVF_RDP_CONFIG_DESC_DEPTH(v)  (((v) >> 8) & 0xFu)
#define OVF_RDP_CONFIG_COMPL_DEPTH(v) (((v) >> 12) & 0xFu)
#define OVF_RDP_CTRL_SOFT_RESET     (1u << 0)
#define OVF_RDP_STATUS_BUSY         (1u << 0)
#define OVF_RDP_STATUS_RESETTING    (1u << 1)
#define OVF_RDP_STATUS_DESC_LEVEL(v)  (((v) >> 8) & 0xFu)
#define OVF_RDP_STATUS_COMPL_LEVEL(v) (((v) >> 12) & 0xFu)
#define OVF_RDP_IRQ_DONE            (1u << 0)
#define OVF_RDP_IRQ_ERROR           (1u << 1)
#define OVF_RDP_COEF_INDEX(i)       ((i) & 0x3FFu)
#define OVF_RDP_COEF_DOPPLER        (1u << 16)

/* COMPLETION ENTRY */
#define OVF_RDP_COMPL_WORDS         7u
#define OVF_RDP_COMPL_STATUS(v)     ((v) & 0xFu)
#define OVF_RDP_COMPL_DETAIL(v)     (((v) >> 4) & 0xFu)
#define OVF_RDP_COMPL_PHASE(v)      (((v) >> 8) & 0x3u)
#define OVF_RDP_COMPL_OVERFLOW      (1u << 16)

enum ovf_rdp_status {
  OVF_RDP_OK          = 0,
  OVF_RDP_MALFORMED   = 1,
  OVF_RDP_WINDOW      = 2,
  OVF_RDP_READ_ERROR  = 3,
  OVF_RDP_WRITE_ERROR = 4,
  OVF_RDP_ABORTED     = 5
};

enum ovf_rdp_phase {
  OVF_RDP_PHASE_FETCH   = 0,
  OVF_RDP_PHASE_RANGE   = 1,
  OVF_RDP_PHASE_DOPPLER = 2
};

/* Detail of a WINDOW completion */
enum ovf_rdp_buffer {
  OVF_RDP_BUFFER_DESCRIPTOR = 0,
  OVF_RDP_BUFFER_ADC        = 1,
  OVF_RDP_BUFFER_RANGE_CUBE = 2,
  OVF_RDP_BUFFER_DOPPLER    = 3,
  OVF_RDP_BUFFER_POWER_MAP  = 4,
  OVF_RDP_BUFFER_RECORDS    = 5,
  OVF_RDP_BUFFER_BURST      = 15
};

/* FRAME DESCRIPTOR, eight 64-bit words at a 64-byte aligned address */
#define OVF_RDP_DESC_ALIGN          64u
#define OVF_RDP_ADDR_MASK           0xFFFFFFFFFFull

#define OVF_RDP_W0(adc, n, ns) \
  (((uint64_t)(adc) & OVF_RDP_ADDR_MASK) | ((uint64_t)((n) & 0x7FFu) << 40) | \
   ((uint64_t)((ns) & 0x7FFu) << 52))
#define OVF_RDP_W1(chirp_stride, chan_stride) \
  ((uint64_t)(uint32_t)(chirp_stride) | ((uint64_t)(uint32_t)(chan_stride) << 32))
#define OVF_RDP_W2(range_cube, c, nc) \
  (((uint64_t)(range_cube) & OVF_RDP_ADDR_MASK) | ((uint64_t)((c) & 0x1FFu) << 40) | \
   ((uint64_t)((nc) & 0x1FFu) << 52))
#define OVF_RDP_W3(doppler_cube, channels, r_bins) \
  (((uint64_t)(doppler_cube) & OVF_RDP_ADDR_MASK) | ((uint64_t)((channels) & 0x1FFu) << 40) | \
   ((uint64_t)((r_bins) & 0x7FFu) << 52))
#define OVF_RDP_W4(power_map, range_scale, doppler_scale) \
  (((uint64_t)(power_map) & OVF_RDP_ADDR_MASK) | ((uint64_t)((range_scale) & 0x3FFu) << 40) | \
   ((uint64_t)((doppler_scale) & 0xFFu) << 52))
#define OVF_RDP_W5(det_list, capacity, power_shift) \
  (((uint64_t)(det_list) & OVF_RDP_ADDR_MASK) | ((uint64_t)((capacity) & 0xFFFFu) << 40) | \
   ((uint64_t)((power_shift) & 0x1Fu) << 56))
#define OVF_RDP_W7(min_range, max_range, tag) \
  ((uint64_t)((min_range) & 0x7FFu) | ((uint64_t)((max_range) & 0x7FFu) << 16) | \
   ((uint64_t)(uint32_t)(tag) << 32))

/* Word 6: passes, outputs and CFAR settings */
#define OVF_RDP_RANGE_PASS          (1ull << 0)
#define OVF_RDP_DOPPLER_PASS        (1ull << 1)
#define OVF_RDP_WRITE_DOPPLER_CUBE  (1ull << 2)
#define OVF_RDP_WRITE_POWER_MAP     (1ull << 3)
#define OVF_RDP_CFAR                (1ull << 4)
#define OVF_RDP_DOPPLER_TEST        (1ull << 5)
#define OVF_RDP_RANGE_TEST          (1ull << 6)
#define OVF_RDP_PEAK_TEST           (1ull << 7)
#define OVF_RDP_DOPPLER_MODE(m)     ((uint64_t)((m) & 0x3u) << 8)
#define OVF_RDP_RANGE_MODE(m)       ((uint64_t)((m) & 0x3u) << 10)
#define OVF_RDP_DOPPLER_GUARD(g)    ((uint64_t)((g) & 0x7u) << 12)
#define OVF_RDP_DOPPLER_TRAIN(t)    ((uint64_t)((t) & 0x1Fu) << 16)
#define OVF_RDP_RANGE_GUARD(g)      ((uint64_t)((g) & 0x7u) << 24)
#define OVF_RDP_RANGE_TRAIN(t)      ((uint64_t)((t) & 0xFu) << 28)
#define OVF_RDP_DOPPLER_ALPHA(a)    ((uint64_t)((a) & 0xFFFFu) << 32)
#define OVF_RDP_RANGE_ALPHA(a)      ((uint64_t)((a) & 0xFFFFu) << 48)

enum ovf_rdp_cfar_mode {
  OVF_RDP_CELL_AVERAGE = 0,
  OVF_RDP_GREATEST_OF  = 1,
  OVF_RDP_SMALLEST_OF  = 2
};

struct ovf_rdp_descriptor {
  uint64_t word[8];
};

/* DETECTION RECORD */
struct ovf_rdp_record {
  uint16_t range_bin;
  uint8_t  doppler_bin;
  uint8_t  flags;
  uint32_t power;
  uint32_t doppler_noise;
  uint32_t range_noise;
};

#define OVF_RDP_FLAG_DOPPLER_TEST   (1u << 0)
#define OVF_RDP_FLAG_RANGE_TEST     (1u << 1)
#define OVF_RDP_FLAG_PEAK_TEST      (1u << 2)
#define OVF_RDP_FLAG_LOWER_ONLY     (1u << 3)
#define OVF_RDP_FLAG_UPPER_ONLY     (1u << 4)

_Static_assert(sizeof(struct ovf_rdp_descriptor) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct ovf_rdp_record) == 16, "record is 16 bytes");

#endif
