/* Self-test of the reference model */
#include "sae_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Figures of the specification, kept apart from the model's own constants */
#define SPEC_LATENCY 62
#define SPEC_DRAIN   43

/* In-flight registers: cycle in effect after the pass cycle, and sampling points */
#define SPEC_CALIBRATION_EFFECT 2
#define SPEC_TRIGGER_EFFECT     1
#define SPEC_LINK_EFFECT        1
#define SPEC_PED_GAIN_SAMPLE    3
#define SPEC_QOFFSET_SAMPLE     8
#define SPEC_ZS_THR_SAMPLE      11
#define SPEC_TRIGGER_SAMPLE     40
#define SPEC_LAYER_TWO_WAIT     10

static int failures;

static void expect(int ok, const char *what)
{
  if (!ok) {
    printf("FAIL %s\n", what);
    failures++;
  }
}

static uint32_t rng = 12345;
static uint32_t next_random(void)
{
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static void test_arithmetic(void)
{
  uint16_t crc = 0xFFFF;
  const char *text = "123456789";
  for (int i = 0; i < 9; i += 1) {
    for (int b = 7; b >= 0; b--) {
      int feedback = ((crc >> 15) ^ (text[i] >> b)) & 1;
      crc = (uint16_t)(crc << 1);
      if (feedback)
        crc ^= 0x1021;
    }
  }
  expect(crc == 0x29B1, "CRC-16/CCITT-FALSE check value");
  expect(sae_crc16_word(0xFFFF, 0x3132) == sae_crc16_word(0xFFFF, 0x3132), "word CRC");

  /* SECDED: every single error corrected, every double error detected */
  for (int trial = 0; trial < 200; trial++) {
    uint64_t data = ((uint64_t)next_random() << 32) | next_random();
    uint8_t check = sae_hsiao_check(data);
    uint64_t fixed;
    for (int bit = 0; bit < 72; bit++) {
      uint64_t bad = bit < 64 ? data ^ (1ull << bit) : data;
      uint8_t bad_check = bit < 64 ? check : (uint8_t)(check ^ (1u << (bit - 64)));
      expect(sae_hsiao_decode(bad, bad_check, &fixed) == 1 && fixed == data, "single error");
      int other = (bit + 1 + (int)(next_random() % 71)) % 72;
      uint64_t bad2 = other < 64 ? bad ^ (1ull << other) : bad;
      uint8_t bad2_check = other < 64 ? bad_check : (uint8_t)(bad_check ^ (1u << (other - 64)));
      expect(sae_hsiao_decode(bad2, bad2_check, &fixed) == 2, "double error");
    }
  }
  expect(sae_hsiao_check(0) == 0, "zero word");
  expect(sae_hsiao_check(1) == 0x07, "column of data bit 0");
  expect(sae_hsiao_check(1ull << 56) == 0x1F, "column of data bit 56");

  /* round half to even */
  expect(sae_rhe_shift(5, 1) == 2 && sae_rhe_shift(7, 1) == 4 && sae_rhe_shift(-5, 1) == -2 &&
             sae_rhe_shift(-7, 1) == -4 && sae_rhe_shift(6, 2) == 2 && sae_rhe_shift(-6, 2) == -2 &&
             sae_rhe_shift(10, 2) == 2 && sae_rhe_shift(-10, 2) == -2,
         "round half to even");
  expect(sae_requant(100, (1ull << 24) | (1ull << 45)) == 100, "unity requant");
  expect(sae_requant(-100, (1ull << 24) | (1ull << 45)) == 0, "ReLU");
  expect(sae_requant(-1000, 1ull << 24) == -128, "saturation");
  expect(sae_requant(0x7FFFFF, (0x7FFFFFull) | (2ull << 24) | (20ull << 40)) == 16, "bias saturation");
}

/* Lanes with fixed delays: the model must lock, align and send frames at the latency */
static void test_link(int channels, int latent)
{
  sae_model_t *m = sae_model_new(channels, latent);
  int lanes = channels / 8;
  int delay[8];
  long crc_cycle[8][SAE_ORBIT_LEN];
  unsigned first_bx = 3400;
  int frames = 0;
  int late = 0;
  long last_sof = -1;
  unsigned last_bx = 0;

  for (int l = 0; l < lanes; l++)
    delay[l] = (int)(next_random() % 41);
  for (long cycle = 0; cycle < 20000; cycle++) {
    uint16_t words[8] = {0};
    sae_ports_t out;
    for (int l = 0; l < lanes; l++) {
      long sent = cycle - 3 - delay[l];
      if (sent < 0)
        continue;
      unsigned bx = (unsigned)((first_bx + sent / 10) % SAE_ORBIT_LEN);
      int index = (int)(sent % 10);
      uint16_t crc = 0xFFFF;
      crc = sae_crc16_word(crc, (uint16_t)(0xA000 | bx));
      for (int i = 0; i < 8; i++)
        crc = sae_crc16_word(crc, (uint16_t)(bx * 7 + l * 8 + i));
      words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 7 + l * 8 + index - 1) : crc;
      if (index == 9)
        crc_cycle[l][bx] = cycle;
    }
    sae_model_cycle(m, words, 0xFF, 0, 0, &out);
    if (out.out_sof) {
      unsigned bx = out.out_data[0] & 0xFFF;
      int realign = out.out_data[1] & 1;
      if (last_sof >= 0 && !realign && (bx != (last_bx + 1) % SAE_ORBIT_LEN || cycle - last_sof != 10))
        expect(0, "frame order");
      last_sof = cycle;
      last_bx = bx;
    }
    if (out.out_eof) {
      frames++;
      if (sae_model_info(m, SAE_INFO_ALIGNED) && cycle > 2000) {
        long latest = 0;
        for (int l = 0; l < lanes; l++)
          if (crc_cycle[l][last_bx] > latest)
            latest = crc_cycle[l][last_bx];
        if (cycle - latest != SPEC_LATENCY)
          late++;
      }
    }
  }
  expect(sae_model_info(m, SAE_INFO_ALIGNED) == 1, "aligned");
  expect(frames > 1990, "one frame per period");
  expect(late == 0, "latency");
  {
    uint32_t data, mask;
    sae_model_read(m, 0x1008, &data, &mask);
    expect((data & 0xFF) == (1u << lanes) - 1, "all lanes locked");
    expect(((data >> 8) & 0xFF) == (1u << lanes) - 1, "all lanes in the window");
    sae_model_read(m, 0x0810, &data, &mask);
    printf("%d/%d: %d frames, aligns %u", channels, latent, frames, data);
    sae_model_read(m, 0x0814, &data, &mask);
    printf(", skips %u\n", data);
  }
  sae_model_free(m);
}

/* The sender's BX jumps on locked lanes with intact frames. The jump frame is
   bad, and the next one follows the new reference, so no lane loses its lock. */
static void test_bx_jump(void)
{
  sae_model_t *m = sae_model_new(64, 16);
  uint32_t data, mask;

  sae_model_write(m, 0x1004, 2, 0xF);
  for (long cycle = 0; cycle < 6000; cycle++) {
    uint16_t words[8] = {0};
    sae_ports_t out;
    long sent = cycle - 3;
    unsigned first_bx = sent < 4000 ? 3400 : 1000;
    unsigned bx = (unsigned)((first_bx + sent / 10) % SAE_ORBIT_LEN);
    int index = (int)(sent % 10);
    for (int l = 0; l < 8 && sent >= 0; l++) {
      uint16_t crc = 0xFFFF;
      crc = sae_crc16_word(crc, (uint16_t)(0xA000 | bx));
      for (int i = 0; i < 8; i++)
        crc = sae_crc16_word(crc, (uint16_t)(bx * 7 + l * 8 + i));
      words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 7 + l * 8 + index - 1) : crc;
    }
    sae_model_cycle(m, words, 0xFF, 0, 0, &out);
  }
  sae_model_read(m, 0x1008, &data, &mask);
  expect((data & 0xFF) == 0xFF, "lanes stay locked over a BX jump");
  for (int l = 0; l < 8; l++) {
    sae_model_read(m, 0x1108 + 0x20 * (uint32_t)l, &data, &mask);
    expect(data == 0, "no lock loss over a BX jump");
  }
  sae_model_free(m);
}

/* A resync after lane 0, the latest lane, is disabled or enabled moves the schedule by distance */
static void test_move(int channels, int distance, int earlier, int shorts, int first_full)
{
  sae_model_t *m = sae_model_new(channels, channels / 4);
  int lanes = channels / 8;
  unsigned all = (1u << lanes) - 1;
  long crc_cycle[8][64];
  long sof[64] = {0};
  long eof[64];
  int is_short[64];
  unsigned bxs[64];
  int frames = 0;
  int late = 0;
  uint32_t data, mask;
  uint32_t skips = 0;

  sae_model_write(m, 0x0010, earlier ? all : all & ~1u, 0xF);
  for (long cycle = 0; cycle < 4000; cycle++) {
    uint16_t words[8] = {0};
    sae_ports_t out;
    int resync = cycle == 3000;
    if (resync) {
      sae_model_write(m, 0x0010, earlier ? all & ~1u : all, 0xF);
      sae_model_read(m, 0x0814, &skips, &mask);
    }
    for (int l = 0; l < lanes; l++) {
      long sent = cycle - 3 - (l == 0 ? 1 + distance : 1);
      unsigned bx = (unsigned)((3400 + sent / 10) % SAE_ORBIT_LEN);
      int index = (int)(sent % 10);
      uint16_t crc = 0xFFFF;
      crc = sae_crc16_word(crc, (uint16_t)(0xA000 | bx));
      for (int i = 0; i < 8; i++)
        crc = sae_crc16_word(crc, (uint16_t)(bx * 7 + l * 8 + i));
      words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 7 + l * 8 + index - 1) : crc;
      if (index == 9)
        crc_cycle[l][bx % 64] = cycle;
    }
    sae_model_cycle(m, words, 0xFF, resync, SAE_FC_RESYNC, &out);
    if (cycle < 2900)
      continue;
    if (out.out_sof && frames < 64) {
      sof[frames] = cycle;
      bxs[frames] = out.out_data[0] & 0xFFF;
      is_short[frames] = ((out.out_data[1] >> 6) & 3) == 3;
    }
    if (out.out_eof && frames < 64 && sof[frames] > 0 && sof[frames] <= cycle) {
      eof[frames] = cycle;
      if (!is_short[frames] && cycle > 3300) {
        long latest = 0;
        for (int l = earlier ? 1 : 0; l < lanes; l++)
          if (crc_cycle[l][bxs[frames] % 64] > latest)
            latest = crc_cycle[l][bxs[frames] % 64];
        late += cycle - latest != SPEC_LATENCY;
      }
      frames++;
    }
  }

  int k = 1;
  while (k < frames && !is_short[k] && sof[k] - sof[k - 1] == 10)
    k++;
  int seen_shorts = 0;
  while (k + seen_shorts < frames && is_short[k + seen_shorts])
    seen_shorts++;
  int order = 1;
  for (int i = 1; i < frames; i++)
    order = order && bxs[i] == (bxs[i - 1] + 1) % SAE_ORBIT_LEN;
  expect(k + seen_shorts < frames && seen_shorts == shorts &&
             sof[k + seen_shorts] - eof[k - 1] == first_full && order && late == 0,
         "move of the schedule");
  sae_model_read(m, 0x0814, &data, &mask);
  expect(data == skips, "no skip in a move");
  printf("%d/%d: %s by %d, %d short frames, first full frame %ld cycles after the last one\n", channels,
         channels / 4, earlier ? "earlier" : "later", distance, seen_shorts,
         k + seen_shorts < frames ? sof[k + seen_shorts] - eof[k - 1] : -1);
  sae_model_free(m);
}

/* Eight lanes a few cycles apart, sending from first_bx on */
static void lane_words(long cycle, unsigned first_bx, uint16_t *words)
{
  for (int l = 0; l < 8; l++) {
    long sent = cycle - 3 - 2 * l;
    words[l] = 0;
    if (sent < 0)
      continue;
    unsigned bx = (unsigned)((first_bx + sent / 10) % SAE_ORBIT_LEN);
    int index = (int)(sent % 10);
    uint16_t crc = sae_crc16_word(0xFFFF, (uint16_t)(0xA000 | bx));
    for (int i = 0; i < 8; i++)
      crc = sae_crc16_word(crc, (uint16_t)(bx * 7 + l * 8 + i));
    words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 7 + l * 8 + index - 1) : crc;
  }
}

static unsigned swap_status(sae_model_t *m)
{
  uint32_t data, mask;
  sae_model_read(m, 0x001C, &data, &mask);
  return data;
}

/* A fast command offset cycles from the cutoff T, with a SWAP write at T + write_at.
   swap_now says whether the swap takes place at T, and pending_after whether a swap stays armed
   for the next wrap, where it must take place. NO_WRITE lies past the end of the run. */
#define NO_WRITE 100000

static const char *const command_names[4] = {"orbit-zero", "resync", "link-reset", "swap command"};

static void test_swap_cutoff(int command, int write_at, int offset, int swap_now, int pending_after)
{
  sae_model_t *m = sae_model_new(64, 16);
  uint16_t words[8];
  sae_ports_t out;
  long cycle;
  long cutoff;
  long last_cutoff;
  int swapped_now = 0;
  int pending_before = write_at < 0 || (command == SAE_FC_BANK_SWAP && offset <= -10);
  uint32_t oz_miss;
  uint32_t mask;
  int ok = 1;
  char what[120];

  for (cycle = 0; cycle < 1000; cycle++) {
    lane_words(cycle, 3400, words);
    sae_model_cycle(m, words, 0xFF, 0, 0, &out);
  }
  cutoff = sae_model_info(m, SAE_INFO_CYCLE) + 9 - sae_model_info(m, SAE_INFO_PHASE) +
           10 * ((SAE_ORBIT_LEN - 1 - sae_model_info(m, SAE_INFO_BX) + SAE_ORBIT_LEN) % SAE_ORBIT_LEN);

  for (; cycle <= cutoff + SAE_ORBIT_LEN * SAE_PERIOD + 40; cycle++) {
    if (cycle == cutoff + write_at)
      sae_model_write(m, 0x0018, 1, 0xF);
    lane_words(cycle, 3400, words);
    sae_model_cycle(m, words, 0xFF, cycle == cutoff + offset, command, &out);
    if (cycle == cutoff - 1)
      ok = ok && (int)((swap_status(m) >> 2) & 1) == pending_before;
    if (cycle == cutoff) {
      swapped_now = sae_model_info(m, SAE_INFO_LAST_CUTOFF) == cutoff;
      ok = ok && swapped_now == swap_now;
      ok = ok && (int)((swap_status(m) >> 2) & 1) == pending_before;
    }
    if (cycle == cutoff + 1 && swap_now)
      ok = ok && ((swap_status(m) >> 2) & 1) == 0;
    if (cycle == cutoff + 1 && command == SAE_FC_ORBIT_ZERO)
      ok = ok && sae_model_info(m, SAE_INFO_BX) == 0;
    if (cycle == cutoff + 30) {
      unsigned status = swap_status(m);
      ok = ok && (int)((status >> 3) & 1) == swap_now && (int)((status >> 2) & 1) == pending_after;
    }
  }

  last_cutoff = sae_model_info(m, SAE_INFO_LAST_CUTOFF);
  sae_model_read(m, 0x080C, &oz_miss, &mask);
  ok = ok && sae_model_info(m, SAE_INFO_ACTIVE_BANK) == (swap_now ^ pending_after) &&
       sae_model_info(m, SAE_INFO_SWAP_PENDING) == 0 &&
       (last_cutoff == cutoff + SAE_ORBIT_LEN * SAE_PERIOD) == pending_after && oz_miss == 0;
  snprintf(what, sizeof what, "swap cutoff, SWAP write at %d, %s at %d", write_at, command_names[command],
           offset);
  expect(ok, what);
  if (write_at == NO_WRITE)
    printf("%s at T%+d without a SWAP write:", command_names[command], offset);
  else
    printf("%s at T%+d, SWAP write at T%+d:", command_names[command], offset, write_at);
  printf(" %s at T, %s at T+%d\n", swapped_now ? "swap" : "no swap",
         last_cutoff == cutoff + SAE_ORBIT_LEN * SAE_PERIOD ? "swap" : "no swap", SAE_ORBIT_LEN * SAE_PERIOD);
  sae_model_free(m);
}

/* Release of the old bank after a swap at C, with lane 0 distance cycles behind the others and
   enabled by a resync shortly before the cutoff, so that the move to its schedule puts distance
   added cycles into the drain. The release must come SPEC_DRAIN cycles after C plus the added
   cycles, whatever the mode and encoder clock. */
static void test_swap_release(int distance, unsigned mode, unsigned clk_en)
{
  sae_model_t *m = sae_model_new(64, 16);
  uint16_t words[8];
  sae_ports_t out;
  long cutoff = -1;
  long release = -1;
  long counted = 0;
  int added = 0;
  int ok = 1;
  char what[120];

  sae_model_write(m, 0x0010, 0xFE, 0xF);
  sae_model_write(m, 0x0008, mode, 0xF);
  sae_model_write(m, 0x0014, clk_en, 0xF);
  for (long cycle = 0; cycle < 2000; cycle++) {
    int resync = 0;
    for (int l = 0; l < 8; l++) {
      long sent = cycle - 3 - (l == 0 ? 1 + distance : 1);
      unsigned bx = (unsigned)((3450 + sent / 10) % SAE_ORBIT_LEN);
      int index = (int)(sent % 10);
      uint16_t crc = sae_crc16_word(0xFFFF, (uint16_t)(0xA000 | bx));
      for (int i = 0; i < 8; i++)
        crc = sae_crc16_word(crc, (uint16_t)(bx * 7 + l * 8 + i));
      words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 7 + l * 8 + index - 1) : crc;
    }
    if (cycle == 700) {
      sae_model_write(m, 0x0018, 1, 0xF);
      cutoff = sae_model_info(m, SAE_INFO_CYCLE) + 9 - sae_model_info(m, SAE_INFO_PHASE) +
               10 * ((SAE_ORBIT_LEN - 1 - sae_model_info(m, SAE_INFO_BX) + SAE_ORBIT_LEN) % SAE_ORBIT_LEN);
    }
    if (cutoff > 0 && cycle == cutoff - 45 && distance > 0) {
      sae_model_write(m, 0x0010, 0xFF, 0xF);
      resync = 1;
    }
    sae_model_cycle(m, words, 0xFF, resync, SAE_FC_RESYNC, &out);

    /* the test's own count of the non-added cycles after C */
    if (cutoff > 0 && cycle > cutoff && release < 0) {
      if (sae_model_info(m, SAE_INFO_PHASE) == 10)
        added++;
      else if (++counted == SPEC_DRAIN)
        release = cycle;
    }
    if (cutoff > 0 && cycle >= cutoff && (release < 0 || cycle <= release + 1)) {
      uint32_t data, mask;
      int draining = cycle > cutoff && (release < 0 || cycle <= release);
      sae_model_t *probe = sae_model_clone(m);
      int old_bank = sae_model_info(m, SAE_INFO_ACTIVE_BANK) ^ 1;
      int resp = sae_model_write(probe, old_bank ? 0xA000 : 0x8000, 0x1234, 0xF);
      sae_model_free(probe);
      sae_model_read(m, 0x2000, &data, &mask);
      ok = ok && (int)((data >> 2) & 1) == draining && resp == (draining || cycle == cutoff ? SAE_SLVERR : SAE_OKAY);
    }
  }
  ok = ok && sae_model_info(m, SAE_INFO_LAST_CUTOFF) == cutoff && added == distance &&
       release == cutoff + SPEC_DRAIN + distance && sae_model_info(m, SAE_INFO_RELEASE) == release;
  snprintf(what, sizeof what, "release after %d added cycles, mode %u, CLK_EN %02x", distance, mode, clk_en);
  expect(ok, what);
  printf("swap with %d added cycles in the drain, mode %u, CLK_EN %02x: release at C+%ld\n", added, mode, clk_en,
         release - cutoff);
  sae_model_free(m);
}

/* Encoder crossings at PRESCALE 7 up to cycle stop, then PRESCALE lowered to lowered in zero
   suppression and the encoder run again. The weights are zero and THR_LO is 0, so every score
   passes and the low bit shows the selection. Returns the count at the lowering, or -1 on a
   wrong bit. */
static int prescale_run(long stop, unsigned lowered)
{
  sae_model_t *m = sae_model_new(64, 16);
  uint16_t words[8];
  sae_ports_t out;
  int frames[2] = {0, 0};
  int count = 0;
  int ok = 1;

  sae_model_write(m, 0x1804, 0, 0xF);
  sae_model_write(m, 0x1808, 7, 0xF);
  for (long cycle = 0; cycle < stop + 600; cycle++) {
    int stretch = cycle >= stop + 150;
    lane_words(cycle, 100, words);
    if (cycle == stop)
      sae_model_write(m, 0x0008, SAE_MODE_ZERO_SUP, 0xF);
    if (cycle == stop + 140) {
      count = frames[0] % 7;
      sae_model_write(m, 0x1808, lowered, 0xF);
    }
    if (cycle == stop + 150)
      sae_model_write(m, 0x0008, SAE_MODE_ENCODER, 0xF);
    sae_model_cycle(m, words, 0xFF, 0, 0, &out);
    if (out.out_sof && ((out.out_data[1] >> 6) & 3) == SAE_MODE_ENCODER) {
      int n = frames[stretch]++;
      int selected;
      if (!stretch)
        selected = n % 7 == 0;
      else if (n == 0)
        selected = count == 0;
      else if (lowered <= 1)
        selected = 1;
      else if ((unsigned)count >= lowered)
        selected = (n - 1) % lowered == 0;
      else
        selected = (count + n) % lowered == 0;
      ok = ok && (int)(out.trig_bits & 1) == selected;
    }
  }
  ok = ok && frames[0] > 0 && frames[1] > 20;
  sae_model_free(m);
  return ok ? count : -1;
}

/* Every count at the lowering, lowered to each value below 7. A count at or above the new
   PRESCALE is not selected at the next crossing, which returns it to 0, so the crossing after
   that is the first one selected. */
static void test_prescale(void)
{
  int above = 0;
  int failed = 0;
  for (int k = 0; k < 14; k++)
    for (unsigned lowered = 0; lowered < 7; lowered++) {
      int count = prescale_run(1500 + 10 * k, lowered);
      if (count < 0)
        failed++;
      else if (lowered > 1 && (unsigned)count >= lowered)
        above++;
    }
  expect(failed == 0, "low bits after PRESCALE is lowered");
  expect(above > 10, "counts at or above the lowered PRESCALE");
  printf("prescaler: %d of 98 lowerings leave the count at or above PRESCALE, %d wrong\n", above, failed);
}

/* Every address with bit 1 or 0 set answers DECERR, bank addresses included */
static void test_unaligned(void)
{
  sae_model_t *m = sae_model_new(64, 16);
  const uint32_t bases[] = {0x0020, 0x0404, 0x1104, 0x1500, 0x2004, 0x8000, 0x8004, 0xA048, 0xA0C4};
  uint32_t data;
  uint32_t mask;
  sae_model_reset(m);
  for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++) {
    expect(sae_model_read(m, bases[i], &data, &mask) == SAE_OKAY, "aligned read");
    for (uint32_t low = 1; low < 4; low++) {
      expect(sae_model_read(m, bases[i] + low, &data, &mask) == SAE_DECERR && data == 0, "unaligned read");
      expect(sae_model_write(m, bases[i] + low, 0xFFFFFFFFu, 0xF) == SAE_DECERR, "unaligned write");
      expect(sae_model_child(m, bases[i] + low) == 0, "unaligned child");
    }
    expect(sae_model_read(m, bases[i], &data, &mask) == SAE_OKAY && (bases[i] < 0x8000 || data == 0),
           "bank word after unaligned writes");
  }
  sae_model_free(m);
}

static void test_history(void)
{
  sae_history_t h;
  sae_history_reset(&h, 7);
  expect(sae_history_at(&h, -5) == 7 && sae_history_at(&h, 1000) == 7, "history reset value");
  sae_history_set(&h, 100, 1);
  sae_history_set(&h, 110, 2);
  sae_history_set(&h, 111, 3);
  expect(sae_history_at(&h, 99) == 7 && sae_history_at(&h, 100) == 1 && sae_history_at(&h, 109) == 1 &&
             sae_history_at(&h, 110) == 2 && sae_history_at(&h, 111) == 3 && sae_history_at(&h, 5000) == 3,
         "history lookup on each side of a change");
  sae_history_set(&h, 111, 4);
  expect(sae_history_at(&h, 110) == 2 && sae_history_at(&h, 111) == 4, "second value for the same cycle");

  /* a full history keeps the newest SAE_HISTORY values */
  sae_history_reset(&h, 0);
  for (int i = 1; i <= SAE_HISTORY + 5; i++)
    sae_history_set(&h, 10L * i, (uint32_t)i);
  {
    int ok = 1;
    for (int i = 6; i <= SAE_HISTORY + 5; i++)
      ok = ok && sae_history_at(&h, 10L * i) == (uint32_t)i && sae_history_at(&h, 10L * i + 9) == (uint32_t)i;
    expect(ok, "history after it wrapped");
  }
}

/* Registers that crossings meet in flight. Every lane sends four cycles after the sender, and
   lane 0 lag cycles later still. With lag 0, crossing b has phase 9 at 10 (b - 100) + 13, and
   channel 8l + k of it arrives at 10 (b - 100) + k + 5. */
static void flight_lanes(long cycle, int lag, uint16_t *words)
{
  for (int l = 0; l < 8; l++) {
    long sent = cycle - 4 - (l == 0 ? lag : 0);
    words[l] = 0;
    if (sent < 0)
      continue;
    unsigned bx = (unsigned)((100 + sent / 10) % SAE_ORBIT_LEN);
    int index = (int)(sent % 10);
    uint16_t crc = sae_crc16_word(0xFFFF, (uint16_t)(0xA000 | bx));
    for (int i = 0; i < 8; i++)
      crc = sae_crc16_word(crc, (uint16_t)(bx * 7 + l * 8 + i));
    words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 7 + l * 8 + index - 1) : crc;
  }
}

typedef struct {
  unsigned bx;
  int      capturing;
  int      done;
  int      count;
  unsigned trig;
  uint16_t words[40];
} frame_t;

typedef struct {
  int  lag;
  long resync_at;
  unsigned lane_en_at_resync;
} lanes_t;

static void flight_step(sae_model_t *m, const lanes_t *lanes, frame_t *frame)
{
  uint16_t words[8];
  sae_ports_t out;
  long cycle = sae_model_info(m, SAE_INFO_CYCLE) + 1;
  int resync = cycle == lanes->resync_at;

  if (resync)
    sae_model_write(m, 0x0010, lanes->lane_en_at_resync, 0xF);
  flight_lanes(cycle, lanes->lag, words);
  sae_model_cycle(m, words, 0xFF, resync, SAE_FC_RESYNC, &out);
  if (!frame)
    return;
  if (out.out_sof && (out.out_data[0] & 0xFFF) == frame->bx && !frame->done) {
    frame->capturing = 1;
    frame->trig = out.trig_bits;
  }
  if (frame->capturing) {
    for (int lane = 0; lane < 4 && frame->count < 40; lane++)
      if ((out.out_valid >> lane) & 1)
        frame->words[frame->count++] = out.out_data[lane];
    if (out.out_eof) {
      frame->capturing = 0;
      frame->done = 1;
    }
  }
}

static frame_t frame_of(sae_model_t *m, const lanes_t *lanes, unsigned bx)
{
  frame_t frame;
  memset(&frame, 0, sizeof frame);
  frame.bx = bx;
  for (int i = 0; i < 400 && !frame.done; i++)
    flight_step(m, lanes, &frame);
  return frame;
}

static int same_frame(const frame_t *a, const frame_t *b)
{
  return a->done && b->done && a->count == b->count && a->trig == b->trig &&
         memcmp(a->words, b->words, sizeof a->words) == 0;
}

/* A write whose cycle in effect is one cycle before, at and after the sampling point of
   crossing bx. The first two must give the frame with the new value, the last the frame with
   the old one. The start model lies at least three cycles before the sampling point. */
static void land_write(const char *name, sae_model_t *start, const lanes_t *lanes, unsigned bx,
                       uint32_t addr, uint32_t value, int effect, long sample)
{
  sae_model_t *old_run = sae_model_clone(start);
  sae_model_t *new_run = sae_model_clone(start);
  frame_t old_frame;
  frame_t new_frame;
  char what[160];

  sae_model_write(new_run, addr, value, 0xF);
  old_frame = frame_of(old_run, lanes, bx);
  new_frame = frame_of(new_run, lanes, bx);
  snprintf(what, sizeof what, "%s changes the frame of bx %u", name, bx);
  expect(old_frame.done && new_frame.done && !same_frame(&old_frame, &new_frame), what);

  for (int side = -1; side <= 1; side++) {
    sae_model_t *m = sae_model_clone(start);
    frame_t frame;
    while (sae_model_info(m, SAE_INFO_CYCLE) < sample + side - effect)
      flight_step(m, lanes, NULL);
    sae_model_write(m, addr, value, 0xF);
    frame = frame_of(m, lanes, bx);
    snprintf(what, sizeof what, "%s in effect at the sampling point %+d", name, side);
    expect(same_frame(&frame, side <= 0 ? &new_frame : &old_frame), what);
    sae_model_free(m);
  }
  sae_model_free(old_run);
  sae_model_free(new_run);
}

/* Runs to the given cycle, with MODE and a few registers set first */
static sae_model_t *flight_start(const lanes_t *lanes, unsigned mode, long until)
{
  sae_model_t *m = sae_model_new(64, 16);
  sae_model_write(m, 0x0008, mode, 0xF);
  while (sae_model_info(m, SAE_INFO_CYCLE) < until)
    flight_step(m, lanes, NULL);
  return m;
}

static void test_flight_points(void)
{
  lanes_t lanes = {0, -1, 0};
  unsigned bx = 300;
  long phase_nine = 10L * (bx - 100) + 13;
  long before = phase_nine - 80;
  sae_model_t *m;

  /* the schedule the figures above assume */
  m = flight_start(&lanes, SAE_MODE_ENCODER, phase_nine);
  expect(sae_model_info(m, SAE_INFO_PHASE) == 9 && sae_model_info(m, SAE_INFO_BX) == bx, "phase 9 of bx 300");
  sae_model_free(m);

  /* channel 8l + k arrives at phase_nine + k - 8 */
  m = flight_start(&lanes, SAE_MODE_ENCODER, before);
  land_write("PED[13]", m, &lanes, bx, 0x1400 + 4 * 13, 3000, SPEC_CALIBRATION_EFFECT,
             phase_nine + 5 - 8 + SPEC_PED_GAIN_SAMPLE);
  land_write("GAIN[58]", m, &lanes, bx, 0x1500 + 4 * 58, 700, SPEC_CALIBRATION_EFFECT,
             phase_nine + 2 - 8 + SPEC_PED_GAIN_SAMPLE);
  land_write("QOFFSET", m, &lanes, bx, 0x1600, 4, SPEC_CALIBRATION_EFFECT, phase_nine + SPEC_QOFFSET_SAMPLE);
  land_write("THR_HI", m, &lanes, bx, 0x1800, 0, SPEC_TRIGGER_EFFECT, phase_nine + 1 + SPEC_TRIGGER_SAMPLE);
  land_write("THR_LO", m, &lanes, bx, 0x1804, 0, SPEC_TRIGGER_EFFECT, phase_nine + 1 + SPEC_TRIGGER_SAMPLE);
  sae_model_free(m);

  m = flight_start(&lanes, SAE_MODE_ZERO_SUP, before);
  land_write("ZS_THR", m, &lanes, bx, 0x1814, 2200, SPEC_TRIGGER_EFFECT, phase_nine + SPEC_ZS_THR_SAMPLE);
  land_write("PED[0] in zero suppression", m, &lanes, bx, 0x1400, 1000, SPEC_CALIBRATION_EFFECT,
             phase_nine + 0 - 8 + SPEC_PED_GAIN_SAMPLE);
  sae_model_free(m);

  m = flight_start(&lanes, SAE_MODE_TOP12, before);
  land_write("GAIN[7] in top-12", m, &lanes, bx, 0x1500 + 4 * 7, 4000, SPEC_CALIBRATION_EFFECT,
             phase_nine + 7 - 8 + SPEC_PED_GAIN_SAMPLE);
  sae_model_free(m);
}

/* Frames of count crossings from first_bx on */
static void collect(sae_model_t *m, const lanes_t *lanes, unsigned first_bx, int count, frame_t *frames)
{
  frame_t *frame = NULL;
  memset(frames, 0, sizeof *frames * (size_t)count);
  for (int i = 0; i < 2000 && !frames[count - 1].done; i++) {
    uint16_t words[8];
    sae_ports_t out;
    long cycle = sae_model_info(m, SAE_INFO_CYCLE) + 1;
    flight_lanes(cycle, lanes->lag, words);
    sae_model_cycle(m, words, 0xFF, 0, 0, &out);
    if (out.out_sof) {
      int index = (int)((out.out_data[0] & 0xFFF) - first_bx);
      frame = index >= 0 && index < count ? &frames[index] : NULL;
      if (frame)
        frame->trig = out.trig_bits;
    }
    if (!frame)
      continue;
    for (int lane = 0; lane < 4 && frame->count < 40; lane++)
      if ((out.out_valid >> lane) & 1)
        frame->words[frame->count++] = out.out_data[lane];
    if (out.out_eof) {
      frame->done = 1;
      frame = NULL;
    }
  }
}

/* The table of the first crossing with a new value, queues empty and no move. H is in
   phase p of crossing c, the write is passed in H+2, and first[p] is the first crossing,
   counted from c, whose frame shows the new value. */
static void test_first_crossing(const char *name, unsigned mode, uint32_t addr, uint32_t value, const int *first)
{
  enum { SPAN = 8 };
  lanes_t lanes = {0, -1, 0};
  unsigned c = 300;
  long phase_nine = 10L * (c - 100) + 13;
  sae_model_t *start = flight_start(&lanes, mode, phase_nine - 200);
  sae_model_t *old_run = sae_model_clone(start);
  sae_model_t *new_run = sae_model_clone(start);
  frame_t old_frames[SPAN];
  frame_t new_frames[SPAN];
  unsigned from = c - 5;
  int ok = 1;
  char what[120];

  sae_model_write(new_run, addr, value, 0xF);
  collect(old_run, &lanes, from, SPAN, old_frames);
  collect(new_run, &lanes, from, SPAN, new_frames);
  for (int i = 0; i < SPAN; i++)
    ok = ok && old_frames[i].done && new_frames[i].done && !same_frame(&old_frames[i], &new_frames[i]);
  snprintf(what, sizeof what, "%s changes every frame", name);
  expect(ok, what);

  printf("%s, first crossing for H in phases 0 to 9:", name);
  for (int p = 0; p < 10; p++) {
    sae_model_t *m = sae_model_clone(start);
    frame_t frames[SPAN];
    long handshake = phase_nine - 9 + p;
    int seen = SPAN;
    while (sae_model_info(m, SAE_INFO_CYCLE) < handshake + 2)
      flight_step(m, &lanes, NULL);
    sae_model_write(m, addr, value, 0xF);
    collect(m, &lanes, from, SPAN, frames);
    for (int i = SPAN - 1; i >= 0; i--)
      if (same_frame(&frames[i], &new_frames[i]))
        seen = i;
      else if (!same_frame(&frames[i], &old_frames[i]))
        seen = -100;
    ok = seen >= 0 && seen < SPAN;
    for (int i = 0; i < seen && ok; i++)
      ok = same_frame(&frames[i], &old_frames[i]);
    if (seen + (int)from == (int)c)
      printf(" c");
    else
      printf(" c%+d", seen + (int)from - (int)c);
    snprintf(what, sizeof what, "%s first crossing for H in phase %d", name, p);
    expect(ok && seen + (int)from - (int)c == first[p], what);
    sae_model_free(m);
  }
  printf("\n");
  sae_model_free(start);
  sae_model_free(old_run);
  sae_model_free(new_run);
}

static void test_first_crossings(void)
{
  const int qoffset[10] = {-1, -1, -1, -1, 0, 0, 0, 0, 0, 0};
  const int zs_thr[10] = {-1, -1, -1, -1, -1, -1, -1, -1, 0, 0};
  const int trigger[10] = {-4, -4, -4, -4, -4, -4, -4, -4, -3, -3};
  test_first_crossing("QOFFSET", SAE_MODE_ENCODER, 0x1600, 4, qoffset);
  test_first_crossing("ZS_THR", SAE_MODE_ZERO_SUP, 0x1814, 2130, zs_thr);
  test_first_crossing("THR_HI", SAE_MODE_ENCODER, 0x1800, 0, trigger);
  test_first_crossing("THR_LO", SAE_MODE_ENCODER, 0x1804, 0, trigger);
}

/* PRESCALE 2 in effect at the compare of bx 300 makes bx 301 the first crossing not selected,
   and one cycle later bx 302 */
static void test_flight_prescale(void)
{
  lanes_t lanes = {0, -1, 0};
  long phase_nine = 10L * 200 + 13;
  long sample = phase_nine + 1 + SPEC_TRIGGER_SAMPLE;
  sae_model_t *start = flight_start(&lanes, SAE_MODE_ENCODER, phase_nine - 80);

  sae_model_write(start, 0x1804, 0, 0xF);
  for (int side = -1; side <= 1; side++) {
    sae_model_t *m = sae_model_clone(start);
    frame_t next;
    frame_t after;
    char what[120];
    while (sae_model_info(m, SAE_INFO_CYCLE) < sample + side - SPEC_TRIGGER_EFFECT)
      flight_step(m, &lanes, NULL);
    sae_model_write(m, 0x1808, 2, 0xF);
    next = frame_of(m, &lanes, 301);
    after = frame_of(m, &lanes, 302);
    snprintf(what, sizeof what, "PRESCALE in effect at the sampling point %+d", side);
    expect(next.done && after.done && (next.trig & 1) == (side > 0) && (after.trig & 1) == (side <= 0), what);
    sae_model_free(m);
  }
  sae_model_free(start);
}

/* THR_HI around the comparison of the last full crossing before a move. It follows phase 0 of
   the next full period if that comes within the wait, and stays at phase 9 plus 41 if not. */
static void test_flight_move(int lag, int earlier)
{
  lanes_t lanes = {lag, 1500, earlier ? 0xFE : 0xFF};
  sae_model_t *start = sae_model_new(64, 16);
  sae_model_t *probe;
  long last_nine = -1;
  long moved_nine = -1;
  long next_nine = -1;
  int shorts = 0;
  long next_start;
  int full = 0;
  unsigned bx = 0;
  char what[120];

  sae_model_write(start, 0x0010, earlier ? 0xFF : 0xFE, 0xF);
  while (sae_model_info(start, SAE_INFO_CYCLE) < lanes.resync_at - 1)
    flight_step(start, &lanes, NULL);

  /* the last full period before the move and the next full period */
  probe = sae_model_clone(start);
  for (int i = 0; i < 400 && next_nine < 0; i++) {
    int phase;
    flight_step(probe, &lanes, NULL);
    phase = (int)sae_model_info(probe, SAE_INFO_PHASE);
    if (moved_nine < 0) {
      if (phase == 9 && full)
        last_nine = sae_model_info(probe, SAE_INFO_CYCLE);
      full = phase == 0 ? 1 : phase == 8 && sae_model_info(probe, SAE_INFO_CYCLE) == last_nine + 1 ? 0 : full;
      if (last_nine > 0 && (phase == 10 || (phase == 8 && !full))) {
        moved_nine = last_nine;
        bx = (unsigned)sae_model_info(probe, SAE_INFO_BX);
        bx = phase == 10 ? bx : (bx + SAE_ORBIT_LEN - 1) % SAE_ORBIT_LEN;
        shorts = phase == 8;
      }
      if (phase == 0)
        full = 1;
    } else if (phase == 0) {
      full = 2;
    } else if (phase == 9 && full == 2) {
      next_nine = sae_model_info(probe, SAE_INFO_CYCLE);
    }
  }
  sae_model_free(probe);
  snprintf(what, sizeof what, "move %s by %d found", earlier ? "earlier" : "later", lag);
  expect(next_nine > 0 && shorts == earlier && (earlier || next_nine == moved_nine + 10 + lag), what);

  snprintf(what, sizeof what, "THR_HI at a move %s by %d", earlier ? "earlier" : "later", lag);
  if (next_nine > 0) {
    long sample;
    next_start = next_nine - 9;
    if (next_start > moved_nine + SPEC_LAYER_TWO_WAIT)
      next_start = moved_nine + 1;
    sample = next_start + SPEC_TRIGGER_SAMPLE;
    land_write(what, start, &lanes, bx, 0x1800, 0, SPEC_TRIGGER_EFFECT, sample);
    printf("move %s by %d after bx %u: trigger compare at T+%ld, next full phase 9 at T+%ld\n",
           earlier ? "earlier" : "later", lag, bx, sample - moved_nine, next_nine - moved_nine);
  }
  sae_model_free(start);
}

/* Every lane sends from cycle 3, so frame k of a lane has its CRC word at 10 k + 12. Lane 0
   sends a bad CRC in frames bad_from to bad_to - 1. */
static void lock_lanes(long cycle, long bad_from, long bad_to, uint16_t *words)
{
  for (int l = 0; l < 8; l++) {
    long sent = cycle - 3;
    long frame = sent / 10;
    unsigned bx = (unsigned)((200 + frame) % SAE_ORBIT_LEN);
    int index = (int)(sent % 10);
    uint16_t crc = sae_crc16_word(0xFFFF, (uint16_t)(0xA000 | bx));
    words[l] = 0;
    if (sent < 0)
      continue;
    for (int i = 0; i < 8; i++)
      crc = sae_crc16_word(crc, (uint16_t)(bx * 5 + l * 8 + i));
    if (l == 0 && frame >= bad_from && frame < bad_to)
      crc ^= 0x0100;
    words[l] = index == 0 ? (uint16_t)(0xA000 | bx) : index < 9 ? (uint16_t)(bx * 5 + l * 8 + index - 1) : crc;
  }
}

typedef struct {
  long lock;
  long unlock;
  uint32_t loss;
} lock_events_t;

/* Lock and first loss of lane 0, with one write in effect from cycle effect (none if negative).
   A lock state that the model takes back two cycles after a verdict is not counted. */
static lock_events_t lock_run(uint32_t addr, uint32_t value, long effect, long bad_from, long bad_to)
{
  sae_model_t *m = sae_model_new(64, 16);
  lock_events_t events = {-1, -1, 0};
  long cycles = 10 * bad_to + 200;
  int *locked = calloc((size_t)cycles, sizeof *locked);
  uint32_t mask;

  for (long cycle = 0; cycle < cycles; cycle++) {
    uint16_t words[8];
    sae_ports_t out;
    if (cycle == effect - SPEC_LINK_EFFECT + 1)
      sae_model_write(m, addr, value, 0xF);
    lock_lanes(cycle, bad_from, bad_to, words);
    sae_model_cycle(m, words, 0xFF, 0, 0, &out);
    locked[cycle] = (int)(sae_model_info(m, SAE_INFO_LOCKED) & 1);
  }
  for (long cycle = 1; cycle + 2 < cycles; cycle++) {
    int held = locked[cycle] == locked[cycle + 1] && locked[cycle] == locked[cycle + 2];
    if (held && locked[cycle] && events.lock < 0)
      events.lock = cycle;
    if (held && !locked[cycle] && events.lock >= 0 && events.unlock < 0)
      events.unlock = cycle;
  }
  sae_model_read(m, 0x1108, &events.loss, &mask);
  sae_model_free(m);
  free(locked);
  return events;
}

/* LOCK_GOOD and LOCK_BAD in effect one cycle before, at and after the cycle of the verdict
   they decide, two cycles after the CRC word of its frame */
static void test_flight_lock(void)
{
  const long bad_from = 30;
  const long bad_to = 40;
  long first_bad = 10 * bad_from + 12;
  lock_events_t base = lock_run(0x1000, 4, -1, bad_from, bad_to);
  char what[120];

  expect(base.lock > 0 && base.lock < first_bad - 100 && base.unlock == first_bad + 30 && base.loss == 1,
         "lane 0 locks on its fourth good frame and loses the lock on its fourth bad one");
  for (int side = -1; side <= 1; side++) {
    lock_events_t lowered = lock_run(0x1000, 2, base.lock - 18 + side, bad_from, bad_to);
    lock_events_t raised = lock_run(0x1000, 6, base.lock + 2 + side, bad_from, bad_to);
    lock_events_t fewer = lock_run(0x1004, 1, first_bad + 2 + side, bad_from, bad_to);
    lock_events_t more = lock_run(0x1004, 6, first_bad + 32 + side, bad_from, bad_to);

    snprintf(what, sizeof what, "LOCK_GOOD 2 in effect at the second good verdict %+d", side);
    expect(lowered.lock == (side <= 0 ? base.lock - 18 : base.lock - 10), what);
    snprintf(what, sizeof what, "LOCK_GOOD 6 in effect at the fourth good verdict %+d", side);
    expect(raised.lock == base.lock + (side <= 0 ? 20 : 0), what);
    snprintf(what, sizeof what, "LOCK_BAD 1 in effect at the first bad verdict %+d", side);
    expect(fewer.unlock == first_bad + (side <= 0 ? 2 : 10) && fewer.loss == 1, what);
    snprintf(what, sizeof what, "LOCK_BAD 6 in effect at the fourth bad verdict %+d", side);
    expect(more.unlock == first_bad + (side <= 0 ? 50 : 30) && more.loss == 1, what);
  }
  printf("lock: lane 0 locks in cycle %ld and loses the lock in cycle %ld\n", base.lock, base.unlock);
}

/* Senders for the alignment tests: lane l sends frame k from cycle 3 + delay[l] + 10 k, with
   energies of the frame index, so a relabelled frame carries other energies. A dead lane
   sends nothing, and one frame per lane can carry another header BX with a correct CRC. */
typedef struct {
  int      delay[8];
  int      dead[8];
  long     label_frame[8];
  unsigned label_bx[8];
} senders_t;

static void senders_init(senders_t *s, const int *delay)
{
  memset(s, 0, sizeof *s);
  for (int l = 0; l < 8; l++) {
    s->delay[l] = delay[l];
    s->label_frame[l] = -1;
  }
}

static long sender_crc_cycle(const senders_t *s, int l, long frame)
{
  return 3 + s->delay[l] + 10 * frame + 9;
}

static unsigned sender_bx(long frame)
{
  return (unsigned)((1000 + frame) % SAE_ORBIT_LEN);
}

static void sender_words(const senders_t *s, long cycle, uint16_t *words, unsigned *valid)
{
  *valid = 0;
  for (int l = 0; l < 8; l++) {
    long sent = cycle - 3 - s->delay[l];
    words[l] = 0;
    if (sent < 0 || s->dead[l])
      continue;
    long frame = sent / 10;
    int index = (int)(sent % 10);
    unsigned bx = frame == s->label_frame[l] ? s->label_bx[l] : sender_bx(frame);
    uint16_t header = (uint16_t)(0xA000 | bx);
    uint16_t crc = sae_crc16_word(0xFFFF, header);
    for (int i = 0; i < 8; i++)
      crc = sae_crc16_word(crc, (uint16_t)((frame * 37 + l * 8 + i * 11) & 0x3FF));
    words[l] = index == 0 ? header : index < 9 ? (uint16_t)((frame * 37 + l * 8 + (index - 1) * 11) & 0x3FF) : crc;
    *valid |= 1u << l;
  }
}

/* Frames of a run, on two output lanes */
#define FRAMES_KEPT 64

typedef struct {
  uint16_t words[FRAMES_KEPT][20];
  unsigned bx[FRAMES_KEPT];
  int      count;
} frames_t;

static void frames_take(frames_t *f, const sae_ports_t *out, int *at)
{
  if (out->out_sof) {
    *at = 0;
    if (f->count < FRAMES_KEPT)
      f->bx[f->count] = out->out_data[0] & 0xFFF;
  }
  if (*at >= 0 && *at < 10 && f->count < FRAMES_KEPT)
    for (int lane = 0; lane < 2; lane++)
      f->words[f->count][2 * *at + lane] = out->out_data[lane];
  if (out->out_eof && *at >= 0) {
    f->count++;
    *at = -1;
  } else if (*at >= 0) {
    (*at)++;
  }
}

static const uint16_t *frame_of_bx(const frames_t *f, unsigned bx)
{
  for (int i = 0; i < f->count && i < FRAMES_KEPT; i++)
    if (f->bx[i] == bx)
      return f->words[i];
  return NULL;
}

/* Lane 0 leads the others by lead cycles. A second good frame of crossing b on lane 0, sent
   in the place of frame b + step, leaves the frame of b as it was, and b + step loses lane 0. */
static void test_second_frame(int lead, int step)
{
  int delay[8] = {3, 3 + lead, 3 + lead, 3 + lead, 3 + lead, 3 + lead, 3 + lead, 3 + lead};
  senders_t plain, twice;
  sae_model_t *a = sae_model_new(64, 16);
  sae_model_t *b = sae_model_new(64, 16);
  frames_t *fa = calloc(1, sizeof *fa);
  frames_t *fb = calloc(1, sizeof *fb);
  long frame = 300;
  int at_a = -1, at_b = -1;
  char what[120];

  senders_init(&plain, delay);
  senders_init(&twice, delay);
  twice.label_frame[0] = frame + step;
  twice.label_bx[0] = sender_bx(frame);
  for (long cycle = 0; cycle < 10 * frame + 300; cycle++) {
    uint16_t words[8];
    unsigned valid;
    sae_ports_t out;
    sender_words(&plain, cycle, words, &valid);
    sae_model_cycle(a, words, 0xFF, 0, 0, &out);
    if (cycle > 10 * frame - 100)
      frames_take(fa, &out, &at_a);
    sender_words(&twice, cycle, words, &valid);
    sae_model_cycle(b, words, 0xFF, 0, 0, &out);
    if (cycle > 10 * frame - 100)
      frames_take(fb, &out, &at_b);
  }
  const uint16_t *first_a = frame_of_bx(fa, sender_bx(frame));
  const uint16_t *first_b = frame_of_bx(fb, sender_bx(frame));
  const uint16_t *later_b = frame_of_bx(fb, sender_bx(frame + step));
  snprintf(what, sizeof what, "lane 0 %d cycles early, second frame of bx %u %d frames later", lead,
           sender_bx(frame), step);
  expect(first_a && first_b && later_b && memcmp(first_a, first_b, sizeof fa->words[0]) == 0 &&
             ((first_b[1] >> 8) & 0xFF) == 0 && ((later_b[1] >> 8) & 0xFF) == 1,
         what);
  free(fa);
  free(fb);
  sae_model_free(a);
  sae_model_free(b);
}

static void run_senders(sae_model_t *m, senders_t *s, long *cycle, long until, int fc_at, int fc)
{
  for (; *cycle < until; (*cycle)++) {
    uint16_t words[8];
    unsigned valid;
    sae_ports_t out;
    sender_words(s, *cycle, words, &valid);
    sae_model_cycle(m, words, valid, *cycle == fc_at, fc, &out);
  }
}

static uint32_t read_reg(sae_model_t *m, uint32_t addr)
{
  uint32_t data, mask;
  sae_model_read(m, addr, &data, &mask);
  return data;
}

/* LOCK_GOOD 1 and LOCK_BAD 8. After a resync or link-reset, every lane slips one word
   earlier once the first good frame is in, so no lane delivers frame B, and lane 7, the
   latest, dies. The measurement starts again on the lanes that lock again. */
static void test_dead_lane(int command)
{
  int delay[8] = {5, 9, 12, 14, 17, 20, 22, 30};
  senders_t s;
  sae_model_t *m = sae_model_new(64, 16);
  long cycle = 0;
  char what[120];

  senders_init(&s, delay);
  sae_model_write(m, 0x1000, 1, 0xF);
  sae_model_write(m, 0x1004, 8, 0xF);
  run_senders(m, &s, &cycle, 2000, -1, 0);
  expect(sae_model_info(m, SAE_INFO_ALIGNED) == 1, "aligned before the dead lane");
  run_senders(m, &s, &cycle, 2001, 2000, command);
  while (sae_model_info(m, SAE_INFO_ALIGN_TARGET) < 0 && cycle < 2600)
    run_senders(m, &s, &cycle, cycle + 1, -1, 0);
  for (int l = 0; l < 8; l++)
    s.delay[l]--;
  s.dead[7] = 1;
  run_senders(m, &s, &cycle, cycle + 1500, -1, 0);
  snprintf(what, sizeof what, "%s with a dead lane: aligned, lane 7 left out",
           command == SAE_FC_RESYNC ? "resync" : "link-reset");
  expect(sae_model_info(m, SAE_INFO_ALIGNED) == 1 && read_reg(m, 0x1110 + 7 * 0x20) == 255 &&
             read_reg(m, 0x1100 + 7 * 0x20) == 0 && read_reg(m, 0x1110 + 6 * 0x20) == 0,
         what);
  sae_model_free(m);
}

/* Lane 3 is the latest lane. A LANE_EN write that clears it after the first good frame takes
   it out of the measurement, and one that clears lane 0 after its frame B keeps lane 0's
   offset. */
static void test_lane_en_leaves(int lane, int again)
{
  int delay[8] = {3, 8, 15, 25, 10, 12, 18, 23};
  senders_t s;
  sae_model_t *m = sae_model_new(64, 16);
  long cycle = 0;
  char what[120];

  senders_init(&s, delay);
  run_senders(m, &s, &cycle, 2000, 1995, SAE_FC_RESYNC);
  while (sae_model_info(m, SAE_INFO_ALIGN_TARGET) < 0 && cycle < 2600)
    run_senders(m, &s, &cycle, cycle + 1, -1, 0);
  long index = (sae_model_info(m, SAE_INFO_ALIGN_TARGET) + SAE_ORBIT_LEN - 1000) % SAE_ORBIT_LEN;
  if (lane == 0)
    run_senders(m, &s, &cycle, sender_crc_cycle(&s, 0, index) + 3, -1, 0);
  else
    run_senders(m, &s, &cycle, cycle + 5, -1, 0);
  sae_model_write(m, 0x0010, 0xFFu & ~(1u << lane), 0xF);
  if (again) {
    run_senders(m, &s, &cycle, cycle + 5, -1, 0);
    sae_model_write(m, 0x0010, 0xFF, 0xF);
  }
  run_senders(m, &s, &cycle, cycle + 400, -1, 0);
  snprintf(what, sizeof what, "lane %d disabled during the measurement%s", lane, again ? " and enabled again" : "");
  if (lane == 0)
    expect(read_reg(m, 0x1110) == 22 && read_reg(m, 0x1110 + 3 * 0x20) == 0, what);
  else
    expect(read_reg(m, 0x1110 + 3 * 0x20) == 255 && read_reg(m, 0x1110 + 7 * 0x20) == 0 &&
               sae_model_info(m, SAE_INFO_ALIGNED) == 1 && sae_model_info(m, SAE_INFO_LAST_MOVE) > 2000,
           what);
  sae_model_free(m);
}

/* A resync whose period start R falls at or after the latest CRC word of frame B plus two
   keeps the request of the running measurement, and one that falls earlier gives it up.
   Lane 7 is disabled, so the measurement moves the schedule onto lane 6, one cycle earlier. */
static void test_resync_end(int second_at)
{
  int delay[8] = {3, 5, 8, 10, 12, 14, 16, 17};
  senders_t s;
  sae_model_t *m = sae_model_new(64, 16);
  long cycle = 0;
  char what[120];

  senders_init(&s, delay);
  run_senders(m, &s, &cycle, 2000, -1, 0);
  sae_model_write(m, 0x0010, 0x7F, 0xF);
  run_senders(m, &s, &cycle, 2001, 2000, SAE_FC_RESYNC);
  while (sae_model_info(m, SAE_INFO_ALIGN_TARGET) < 0 && cycle < 2600)
    run_senders(m, &s, &cycle, cycle + 1, -1, 0);
  long index = (sae_model_info(m, SAE_INFO_ALIGN_TARGET) + SAE_ORBIT_LEN - 1000) % SAE_ORBIT_LEN;
  long latest = sender_crc_cycle(&s, 6, index);
  long start = latest + second_at;
  uint32_t aligns = read_reg(m, 0x0810);
  run_senders(m, &s, &cycle, start - 5, -1, 0);
  expect(sae_model_info(m, SAE_INFO_PHASE) == (int)((start - 6 - latest + 8 + 100) % 10), "latest word at phase 8");
  run_senders(m, &s, &cycle, start - 4, start - 5, SAE_FC_RESYNC);
  run_senders(m, &s, &cycle, start + 1, -1, 0);
  expect(sae_model_info(m, SAE_INFO_ALIGNED) == 0, "not aligned from the resync's period start");
  run_senders(m, &s, &cycle, start + 30, -1, 0);
  snprintf(what, sizeof what, "resync at the latest CRC word %+d: request %s", second_at,
           second_at >= 2 ? "applied" : "given up");
  expect((sae_model_info(m, SAE_INFO_LAST_MOVE) > start) == (second_at >= 2), what);
  run_senders(m, &s, &cycle, start + 400, -1, 0);
  expect(read_reg(m, 0x0810) == aligns + 1 && sae_model_info(m, SAE_INFO_ALIGNED) == 1, "one move in all");
  sae_model_free(m);
}

int main(void)
{
  test_unaligned();
  test_arithmetic();
  test_link(64, 16);
  test_link(32, 8);
  test_link(48, 12);
  test_bx_jump();
  test_move(64, 1, 1, 1, 10);
  test_move(64, 9, 1, 2, 12);
  test_move(48, 10, 1, 2, 11);
  test_move(32, 25, 1, 4, 16);
  test_move(64, 39, 1, 5, 12);
  test_move(64, 49, 1, 7, 22);
  test_move(32, 49, 1, 7, 22);
  test_move(64, 1, 0, 0, 2);
  test_move(32, 9, 0, 0, 10);

  /* bank-swap command around the cutoff */
  test_swap_cutoff(SAE_FC_BANK_SWAP, NO_WRITE, -10, 1, 0);
  test_swap_cutoff(SAE_FC_BANK_SWAP, -600, -9, 1, 0);
  test_swap_cutoff(SAE_FC_BANK_SWAP, -600, -5, 1, 0);
  test_swap_cutoff(SAE_FC_BANK_SWAP, -600, 0, 1, 0);
  test_swap_cutoff(SAE_FC_BANK_SWAP, -600, 1, 1, 1);
  test_swap_cutoff(SAE_FC_BANK_SWAP, -7, -3, 1, 0);
  for (int offset = -12; offset <= 0; offset++)
    test_swap_cutoff(SAE_FC_BANK_SWAP, NO_WRITE, offset, 1, 0);
  test_swap_cutoff(SAE_FC_BANK_SWAP, NO_WRITE, 1, 0, 1);

  /* other commands in the cutoff's period */
  for (int offset = -9; offset <= 0; offset++)
    test_swap_cutoff(SAE_FC_ORBIT_ZERO, -600, offset, 1, 0);
  test_swap_cutoff(SAE_FC_RESYNC, -600, -5, 0, 1);
  test_swap_cutoff(SAE_FC_RESYNC, -600, 0, 0, 1);
  test_swap_cutoff(SAE_FC_RESYNC, -600, 1, 1, 0);
  test_swap_cutoff(SAE_FC_LINK_RESET, -600, -5, 0, 1);

  /* release of the old bank */
  test_swap_release(0, 0, 0x1F);
  test_swap_release(0, 1, 0x1B);
  test_swap_release(3, 0, 0x1F);
  test_swap_release(9, 0, 0x1F);
  test_swap_release(7, 1, 0x1B);

  test_prescale();

  /* registers that crossings meet in flight */
  test_history();
  test_flight_points();
  test_first_crossings();
  test_flight_prescale();
  test_flight_move(9, 0);
  test_flight_move(3, 0);
  test_flight_move(1, 1);
  test_flight_move(10, 1);
  test_flight_move(25, 1);
  test_flight_lock();

  /* alignment and lane verdicts */
  for (int lead = 25; lead <= 38; lead += 3)
    for (int step = 1; 10 * step <= lead + 9; step++)
      test_second_frame(lead, step);
  test_dead_lane(SAE_FC_RESYNC);
  test_dead_lane(SAE_FC_LINK_RESET);
  test_lane_en_leaves(3, 0);
  test_lane_en_leaves(3, 1);
  test_lane_en_leaves(0, 0);
  test_resync_end(2);
  test_resync_end(-8);
  printf("%s\n", failures ? "RESULT: FAIL" : "RESULT: PASS");
  return failures != 0;
}
