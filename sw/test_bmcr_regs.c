#include <stdio.h>

#include "bmcr_regs.h"

struct offset_row {
  const char *name;
  unsigned long long got;
  unsigned long long want;
};

struct field_row {
  const char *name;
  unsigned long long mask;
  unsigned long long shift;
  unsigned hi;
  unsigned lo;
};

#define OFFSET(name, want) {#name, (name), (want)}
#define FIELD(field, hi, lo) {#field, field##_MASK, field##_SHIFT, (hi), (lo)}

/* typed from the Beatrice-MCR interface, Registers */
static const struct offset_row offsets[] = {
    OFFSET(BMCR_ID_OFFSET, 0x000),
    OFFSET(BMCR_CTRL_OFFSET, 0x004),
    OFFSET(BMCR_COMMIT_OFFSET, 0x008),
    OFFSET(BMCR_STATUS_OFFSET, 0x00C),
    OFFSET(BMCR_IRQ_STATUS_OFFSET, 0x010),
    OFFSET(BMCR_IRQ_ENABLE_OFFSET, 0x014),
    OFFSET(BMCR_COEF_INDEX_OFFSET, 0x020),
    OFFSET(BMCR_COEF_DATA_LO_OFFSET, 0x024),
    OFFSET(BMCR_COEF_DATA_HI_OFFSET, 0x028),
    OFFSET(BMCR_SERVO_ACQ_OFFSET, 0x040),
    OFFSET(BMCR_SERVO_TRK_OFFSET, 0x044),
    OFFSET(BMCR_LOCK_THRESHOLD_OFFSET, 0x048),
    OFFSET(BMCR_UNLOCK_THRESHOLD_OFFSET, 0x04C),
    OFFSET(BMCR_LOCK_COUNT_OFFSET, 0x050),
    OFFSET(BMCR_HOLDOVER_TICKS_OFFSET, 0x054),
    OFFSET(BMCR_FREQ_LIMIT_OFFSET, 0x058),
    OFFSET(BMCR_CODEC_LATENCY_OFFSET, 0x05C),
    OFFSET(BMCR_RATE_SHIFTS_OFFSET, 0x060),
    OFFSET(BMCR_FILL_SHIFTS_OFFSET, 0x064),
    OFFSET(BMCR_FILL_LIMIT_OFFSET, 0x068),
    OFFSET(BMCR_SERVO_FREQ_OFFSET, 0x070),
    OFFSET(BMCR_SERVO_PHASE_ERROR_OFFSET, 0x074),
    OFFSET(BMCR_STREAM_CFG_OFFSET, 0x00),
    OFFSET(BMCR_STREAM_BASE_OFFSET, 0x04),
    OFFSET(BMCR_STREAM_DEPTH_OFFSET, 0x08),
    OFFSET(BMCR_STREAM_FILL_TARGET_OFFSET, 0x0C),
    OFFSET(BMCR_STREAM_PACKET_FRAMES_OFFSET, 0x10),
    OFFSET(BMCR_STREAM_LATENCY_OFFSET, 0x14),
    OFFSET(BMCR_STREAM_EVENT_ENABLE_OFFSET, 0x18),
    OFFSET(BMCR_STREAM_STATE_OFFSET, 0x20),
    OFFSET(BMCR_STREAM_FILL_OFFSET, 0x24),
    OFFSET(BMCR_STREAM_RATIO_OFFSET, 0x28),
    OFFSET(BMCR_STREAM_PHASE_ERROR_OFFSET, 0x2C),
    OFFSET(BMCR_STREAM_LATE_COUNT_OFFSET, 0x30),
    OFFSET(BMCR_STREAM_MISSING_COUNT_OFFSET, 0x34),
    OFFSET(BMCR_STREAM_DISCONT_COUNT_OFFSET, 0x38),
    OFFSET(BMCR_STREAM_EVENTS_OFFSET, 0x3C),
    OFFSET(BMCR_STREAM_REG(0, BMCR_STREAM_CFG_OFFSET), 0x100),
    OFFSET(BMCR_STREAM_REG(1, BMCR_STREAM_CFG_OFFSET), 0x140),
    OFFSET(BMCR_STREAM_REG(2, BMCR_STREAM_DEPTH_OFFSET), 0x188),
    OFFSET(BMCR_STREAM_REG(3, BMCR_STREAM_EVENTS_OFFSET), 0x1FC),
    OFFSET(BMCR_ID_VALUE, 0x424D4352),
    OFFSET(BMCR_NUM_STREAMS, 4),
    OFFSET(BMCR_BUF_WORDS, 12288),
    OFFSET(BMCR_COEF_WORDS, 4096),
    OFFSET(BMCR_FREQ_LIMIT_MAX, 0x00F00000),
    OFFSET(BMCR_RATE_48K, 0),
    OFFSET(BMCR_RATE_96K, 1),
    OFFSET(BMCR_RATE_192K, 2),
    OFFSET(BMCR_STATE_DISABLED, 0),
    OFFSET(BMCR_STATE_WAITING, 1),
    OFFSET(BMCR_STATE_ALIGNING, 2),
    OFFSET(BMCR_STATE_PLAYING, 3),
    OFFSET(BMCR_STATE_MUTED, 4),
    OFFSET(BMCR_REFUSAL_NONE, 0),
    OFFSET(BMCR_REFUSAL_RATE, 1),
    OFFSET(BMCR_REFUSAL_CHANNELS, 2),
    OFFSET(BMCR_REFUSAL_DEPTH, 3),
    OFFSET(BMCR_REFUSAL_FIT, 4),
    OFFSET(BMCR_REFUSAL_OVERLAP, 5),
    OFFSET(BMCR_EVENT_ALL_MASK, 0x3FF),
};

static const struct field_row fields[] = {
    FIELD(BMCR_CTRL_ENABLE, 0, 0),
    FIELD(BMCR_CTRL_REF_SELECT, 5, 4),
    FIELD(BMCR_COMMIT_STREAM, 3, 0),
    FIELD(BMCR_COMMIT_REF, 4, 4),
    FIELD(BMCR_STATUS_ENABLED, 0, 0),
    FIELD(BMCR_STATUS_SERVO_LOCK, 1, 1),
    FIELD(BMCR_STATUS_HOLDOVER, 2, 2),
    FIELD(BMCR_STATUS_COMMIT_BUSY, 3, 3),
    FIELD(BMCR_STATUS_REF_ACTIVE, 5, 4),
    FIELD(BMCR_IRQ_SERVO_LOCK_CHANGE, 0, 0),
    FIELD(BMCR_IRQ_TIME_STEP, 1, 1),
    FIELD(BMCR_IRQ_STATUS_STREAM, 7, 4),
    FIELD(BMCR_COEF_INDEX_INDEX, 11, 0),
    FIELD(BMCR_COEF_DATA_HI_DATA, 7, 0),
    FIELD(BMCR_COEF_WORD_COEF, 39, 18),
    FIELD(BMCR_COEF_WORD_DELTA, 17, 0),
    FIELD(BMCR_SHIFTS_KP_SHIFT, 4, 0),
    FIELD(BMCR_SHIFTS_KI_SHIFT, 12, 8),
    FIELD(BMCR_FILL_SHIFTS_KP_SHIFT, 5, 0),
    FIELD(BMCR_FILL_SHIFTS_KI_SHIFT, 13, 8),
    FIELD(BMCR_LOCK_COUNT_COUNT, 7, 0),
    FIELD(BMCR_HOLDOVER_TICKS_TICKS, 15, 0),
    FIELD(BMCR_CFG_ENABLE, 0, 0),
    FIELD(BMCR_CFG_CHANNELS, 12, 8),
    FIELD(BMCR_CFG_RATE, 17, 16),
    FIELD(BMCR_BASE_BASE, 13, 0),
    FIELD(BMCR_DEPTH_DEPTH, 13, 0),
    FIELD(BMCR_FILL_TARGET_TARGET, 13, 0),
    FIELD(BMCR_PACKET_FRAMES_FRAMES, 7, 0),
    FIELD(BMCR_STATE_STATE, 2, 0),
    FIELD(BMCR_STATE_LOCK, 4, 4),
    FIELD(BMCR_STATE_REFUSAL, 10, 8),
    FIELD(BMCR_EVENT_LATE, 0, 0),
    FIELD(BMCR_EVENT_MISSING, 1, 1),
    FIELD(BMCR_EVENT_DISCONT, 2, 2),
    FIELD(BMCR_EVENT_MALFORMED, 3, 3),
    FIELD(BMCR_EVENT_OVERRUN, 4, 4),
    FIELD(BMCR_EVENT_UNDERRUN, 5, 5),
    FIELD(BMCR_EVENT_PORT_UNDERRUN, 6, 6),
    FIELD(BMCR_EVENT_GROUP_MISSED, 7, 7),
    FIELD(BMCR_EVENT_LOCK_CHANGE, 8, 8),
    FIELD(BMCR_EVENT_COMMIT_ERROR, 9, 9),
};

int main(void) {
  unsigned passed = 0;
  unsigned failed = 0;
  size_t i;

  for (i = 0; i < sizeof offsets / sizeof offsets[0]; i++) {
    if (offsets[i].got == offsets[i].want) {
      passed++;
    } else {
      failed++;
      printf("FAIL %s: 0x%llx, expected 0x%llx\n", offsets[i].name, offsets[i].got,
             offsets[i].want);
    }
  }

  for (i = 0; i < sizeof fields / sizeof fields[0]; i++) {
    unsigned width = fields[i].hi - fields[i].lo + 1;
    unsigned long long want = ((1ull << width) - 1) << fields[i].lo;
    if (fields[i].mask == want && fields[i].shift == fields[i].lo) {
      passed++;
    } else {
      failed++;
      printf("FAIL %s: mask 0x%llx shift %llu, expected [%u:%u]\n", fields[i].name,
             fields[i].mask, fields[i].shift, fields[i].hi, fields[i].lo);
    }
  }

  /* the accessors round-trip a field */
  if (BMCR_FIELD_GET(BMCR_CFG_CHANNELS, BMCR_FIELD_PREP(BMCR_CFG_CHANNELS, 16u)) == 16u &&
      BMCR_FIELD_PREP(BMCR_CFG_RATE, BMCR_RATE_192K) == 0x20000u) {
    passed++;
  } else {
    failed++;
    printf("FAIL field accessors\n");
  }

  printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
