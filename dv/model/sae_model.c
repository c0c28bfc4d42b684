/* Sigtuna-AE transaction-level reference model */
#include "sae_model.h"

/* The alignment takes a lane frame at its verdict, two cycles after the CRC word, and its
   request reaches the schedule in the cycle after the measurement ends. Lanes are left out
   50 cycles after the first CRC word of frame B, and a measurement without frame B starts
   again on a good frame whose CRC word comes 102 cycles after the first one's. */
#define ALIGN_VERDICT_DELAY 2
#define ALIGN_LEAVE_OUT     50
#define ALIGN_RESTART       102

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define RING 64
/* Full-period cycles after the cutoff up to the last draining cycle */
#define DRAIN_CYCLES 43
#define SHORT_MODE 3

/* Cycles from the pass cycle of a write to the first cycle in which it is in effect */
#define CALIBRATION_WRITE_DELAY 2
#define TRIGGER_WRITE_DELAY     1
#define LINK_WRITE_DELAY        1

/* Cycles from a lane frame's CRC word to the verdict that compares LOCK_GOOD or LOCK_BAD */
#define LOCK_VERDICT_DELAY 2

/* Sampling points of the registers that a crossing may meet in flight. Pedestal and gain
   count from the channel word on lane_data, QOFFSET and ZS_THR from phase 9, and the
   trigger comparison from phase 0 of the next full period. */
#define PED_GAIN_SAMPLE  3
#define QOFFSET_SAMPLE   8
#define ZS_THR_SAMPLE    11
#define TRIGGER_SAMPLE   40

/* A full period that starts later than this after phase 9 finds layer two done on the
   deskew's empty beat, as if it had started at phase 9 plus one */
#define LAYER_TWO_WAIT   10

typedef struct {
  uint64_t data;
  uint8_t  check;
} codeword_t;

typedef struct {
  int      valid;
  int      epoch;
  long     period;
  unsigned bx;
  uint16_t energy[8];
  long     arrival[8];
} stored_frame_t;

typedef struct {
  int      index;
  int      skip;
  uint16_t words[10];
  int      lost;
  unsigned header_period_bx;
  long     header_period;
  int      header_locked;

  int      locked;
  int      first;
  int      good_count;
  int      bad_count;

  /* lock decision of the last verdict, checked again at recheck_at */
  long     recheck_at;
  int      recheck_lock;
  int      recheck_count;
  int      recheck_taken;
  int      have_expect;
  unsigned expect_bx;

  uint32_t crc_err;
  uint32_t lock_loss;
  uint32_t align_err;
  int      in_window;
  unsigned offset;

  long     word_cycle[10];
  stored_frame_t slot[8];
  long     lock_cycle;
  int      verdict_due;
  long     verdict_crc;
  unsigned verdict_bx;
} lane_t;

typedef struct {
  long     t_last;
  int      is_short;
  unsigned bx;
  int      realign;
  int      bank;
  unsigned lane_err_raw;
  uint16_t raw[SAE_MAX_CH];
  long     arrival[SAE_MAX_CH];
  long     next_start;
  int      mode;
  int      n_out;
  unsigned lane_en;
  int      sampled;
  int      computed;
  int      finished;
  uint32_t score;
  uint16_t words[40];
  unsigned trig;
} xing_t;

enum { ALIGN_IDLE, ALIGN_WAIT_LOCK, ALIGN_WAIT_FIRST, ALIGN_MEASURE };
enum { RESTART_NONE, RESTART_RESYNC, RESTART_LINK_RESET };

struct sae_model {
  int channels;
  int latent;
  int lanes;

  long cycle;

  /* schedule */
  unsigned bx;
  int      phase;
  long     period;
  int      short_period;
  int      added;
  int      move_pending;
  long     move_t;
  long     move_ready;
  unsigned move_b;
  int      period_realign;
  int      period_counted;
  int      period_bank;
  uint32_t orbit;
  unsigned fc_pending;

  /* alignment */
  int      align_state;
  long     wait_first_at;
  long     first_verdict_from;
  long     first_good_cycle;
  unsigned participants;
  unsigned target_b;
  long     first_b_cycle;
  unsigned delivered;
  long     deliver_cycle[SAE_MAX_LANES];
  int      restart;
  unsigned restart_participants;
  int      aligned;
  long     aligned_at;
  long     last_move;

  /* link */
  lane_t   lane[SAE_MAX_LANES];
  int      epoch;
  int      trace;

  /* crossings */
  xing_t   ring[RING];
  long     head;
  long     tail;
  long     frames;
  long     last_readout;
  int      last_frame_lanes;
  long     next_start_open;

  /* weight store */
  codeword_t bank[2][SAE_SLICES][SAE_SLICE_WORDS];
  int      active_bank;
  int      swap_armed;
  int      cutoff_armed;
  long     swap_arm_at;
  long     last_cutoff;
  long     release;
  int      stage_valid;
  int      stage_bank;
  int      stage_slice;
  int      stage_word;
  int      stage_half;
  uint32_t stage_data;
  uint32_t corr[2];
  uint32_t ded[2];

  /* registers */
  unsigned mode;
  unsigned out_lanes;
  unsigned lane_en;
  unsigned clk_en;
  uint32_t scratch;
  uint32_t upset[13];
  uint32_t oz_miss;
  uint32_t aligns;
  uint32_t skips;
  unsigned lock_good;
  unsigned lock_bad;
  uint16_t ped[SAE_MAX_CH];
  uint16_t gain[SAE_MAX_CH];
  unsigned qoffset;
  uint32_t thr_hi;
  uint32_t thr_lo;
  unsigned prescale;
  unsigned prescale_count;
  uint32_t cnt_hi;
  uint32_t cnt_lo;
  unsigned zs_thr;
  unsigned scrub;

  /* values as the datapath meets them */
  sae_history_t ped_history[SAE_MAX_CH];
  sae_history_t gain_history[SAE_MAX_CH];
  sae_history_t qoffset_history;
  sae_history_t zs_thr_history;
  sae_history_t thr_hi_history;
  sae_history_t thr_lo_history;
  sae_history_t prescale_history;
  sae_history_t lock_good_history;
  sae_history_t lock_bad_history;
};

/* ------------------------------------------------------------------------ */
/* Register history                                                          */

void sae_history_reset(sae_history_t *h, uint32_t value)
{
  h->from[0] = -1000000;
  h->value[0] = value;
  h->newest = 0;
  h->count = 1;
}

/* Writes come in the order of their cycles in effect. A second value for the same cycle
   replaces the first, and the oldest value is dropped when the history is full. */
void sae_history_set(sae_history_t *h, long from, uint32_t value)
{
  if (h->from[h->newest] >= from) {
    h->value[h->newest] = value;
    return;
  }
  h->newest = (h->newest + 1) % SAE_HISTORY;
  h->from[h->newest] = from;
  h->value[h->newest] = value;
  if (h->count < SAE_HISTORY)
    h->count++;
}

uint32_t sae_history_at(const sae_history_t *h, long cycle)
{
  int index = h->newest;
  for (int i = 1; i < h->count && h->from[index] > cycle; i++)
    index = (index + SAE_HISTORY - 1) % SAE_HISTORY;
  return h->value[index];
}

/* ------------------------------------------------------------------------ */
/* Arithmetic                                                                */

uint16_t sae_crc16_word(uint16_t crc, uint16_t word)
{
  for (int i = 15; i >= 0; i--) {
    int feedback = ((crc >> 15) ^ (word >> i)) & 1;
    crc = (uint16_t)(crc << 1);
    if (feedback)
      crc ^= 0x1021;
  }
  return crc;
}

static uint8_t hsiao_column[64];

static void hsiao_build(void)
{
  int d = 0;
  if (hsiao_column[0])
    return;
  for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++)
      for (int c = b + 1; c < 8; c++)
        hsiao_column[d++] = (uint8_t)((1u << a) | (1u << b) | (1u << c));
  for (int i = 0; i < 8; i++) {
    uint8_t column = 0;
    for (int k = 0; k < 5; k++)
      column |= (uint8_t)(1u << ((i + k) % 8));
    hsiao_column[d++] = column;
  }
}

uint8_t sae_hsiao_check(uint64_t data)
{
  uint8_t check = 0;
  hsiao_build();
  for (int d = 0; d < 64; d++)
    if ((data >> d) & 1)
      check ^= hsiao_column[d];
  return check;
}

/* Returns 0 clean, 1 corrected, 2 uncorrectable */
int sae_hsiao_decode(uint64_t data, uint8_t check, uint64_t *corrected)
{
  uint8_t syndrome = (uint8_t)(sae_hsiao_check(data) ^ check);
  *corrected = data;
  if (syndrome == 0)
    return 0;
  if ((syndrome & (syndrome - 1)) == 0)
    return 1;
  for (int d = 0; d < 64; d++) {
    if (hsiao_column[d] == syndrome) {
      *corrected = data ^ (1ull << d);
      return 1;
    }
  }
  return 2;
}

/* Exact value / 2^shift, rounded half to even */
int64_t sae_rhe_shift(int64_t value, unsigned shift)
{
  if (shift == 0)
    return value;
  int64_t unit = (int64_t)1 << shift;
  int64_t quotient = value >= 0 ? value / unit : -((-value + unit - 1) / unit);
  int64_t remainder = value - quotient * unit;
  int64_t half = unit / 2;
  if (remainder > half || (remainder == half && (quotient & 1)))
    quotient++;
  return quotient;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
  return value < low ? low : (value > high ? high : value);
}

int sae_requant(int32_t acc, uint64_t bias_word)
{
  int32_t bias = (int32_t)(bias_word & 0xFFFFFF);
  if (bias & 0x800000)
    bias -= 0x1000000;
  unsigned mult = (unsigned)((bias_word >> 24) & 0xFFFF);
  unsigned shift = (unsigned)((bias_word >> 40) & 0x1F);
  int relu = (int)((bias_word >> 45) & 1);

  int64_t t = clamp64((int64_t)acc + bias, -(1 << 23), (1 << 23) - 1);
  if (relu && t < 0)
    t = 0;
  return (int)clamp64(sae_rhe_shift(t * (int64_t)mult, shift), -128, 127);
}

void sae_network(int channels, int latent,
                 const int8_t *w1, const int8_t *w2,
                 const uint64_t *bias1, const uint64_t *bias2,
                 const uint8_t *act, int8_t *hidden, int8_t *latent_out)
{
  int8_t h[SAE_HIDDEN];
  for (int j = 0; j < SAE_HIDDEN; j++) {
    int32_t acc = 0;
    for (int i = 0; i < channels; i++)
      acc += (int32_t)w1[j * SAE_MAX_CH + i] * (int32_t)act[i];
    h[j] = (int8_t)sae_requant(acc, bias1[j]);
    if (hidden)
      hidden[j] = h[j];
  }
  for (int k = 0; k < SAE_MAX_LATENT; k++) {
    int32_t acc = 0;
    if (k >= latent) {
      latent_out[k] = 0;
      continue;
    }
    for (int j = 0; j < SAE_HIDDEN; j++)
      acc += (int32_t)w2[k * SAE_HIDDEN + j] * (int32_t)h[j];
    latent_out[k] = (int8_t)sae_requant(acc, bias2[k]);
  }
}

static unsigned bitlen(uint32_t value)
{
  unsigned n = 0;
  while (value) {
    n++;
    value >>= 1;
  }
  return n;
}

/* ------------------------------------------------------------------------ */
/* Weight store                                                              */

static int word_mapped(const sae_model_t *m, int slice, int word)
{
  if (slice < 32) {
    int group = slice % 4;
    if (word < m->channels / 8)
      return 1;
    if (word == 8 || word == 9) {
      int first = group < 2 ? 8 * group : 8 * (group - 2);
      return first < m->latent;
    }
    return 0;
  }
  if (slice < SAE_SLICES) {
    int l = slice - 32;
    if (word < 4)
      return 1;
    if (word == 4 || word == 5)
      return 8 * (word - 4) + l < m->latent;
  }
  return 0;
}

static uint64_t bank_word(sae_model_t *m, int bank, int slice, int word)
{
  uint64_t data;
  codeword_t *cw = &m->bank[bank][slice][word];
  int status = sae_hsiao_decode(cw->data, cw->check, &data);
  if (status == 1) {
    m->corr[bank] += m->corr[bank] != 0xFFFFFFFFu;
    cw->data = data;
    cw->check = sae_hsiao_check(data);
  }
  return data;
}

static void unpack_bank(sae_model_t *m, int bank, int8_t *w1, int8_t *w2,
                        uint64_t *bias1, uint64_t *bias2)
{
  memset(w1, 0, SAE_HIDDEN * SAE_MAX_CH);
  memset(w2, 0, SAE_MAX_LATENT * SAE_HIDDEN);
  for (int j = 0; j < SAE_HIDDEN; j++)
    for (int i = 0; i < m->channels; i++) {
      uint64_t word = bank_word(m, bank, 4 * (i % 8) + j / 8, i / 8);
      w1[j * SAE_MAX_CH + i] = (int8_t)(word >> (8 * (j % 8)));
    }
  for (int k = 0; k < m->latent; k++)
    for (int h = 0; h < SAE_HIDDEN; h++) {
      int rem = h % 16;
      int row = rem < 8 ? rem : rem - 8;
      int group = rem < 8 ? k / 8 : 2 + k / 8;
      uint64_t word = bank_word(m, bank, 4 * row + group, 8 + h / 16);
      w2[k * SAE_HIDDEN + h] = (int8_t)(word >> (8 * (k % 8)));
    }
  for (int j = 0; j < SAE_HIDDEN; j++)
    bias1[j] = bank_word(m, bank, 32 + j % 8, j / 8);
  for (int k = 0; k < SAE_MAX_LATENT; k++)
    bias2[k] = k < m->latent ? bank_word(m, bank, 32 + k % 8, 4 + k / 8) : 0;
}

static int bank_writable(const sae_model_t *m, int bank)
{
  if (bank == m->active_bank)
    return 0;
  if (m->cycle <= m->release)
    return 0;
  return 1;
}

static int bank_access(sae_model_t *m, uint32_t addr, int write, uint32_t data,
                       unsigned strb, uint32_t *rdata, int forced)
{
  int bank = (addr & 0xFFFF) >= 0xA000;
  unsigned offset = (addr & 0xFFFF) - (bank ? 0xA000 : 0x8000);
  int slice = (int)(offset / 0x80);
  int word = (int)((offset % 0x80) / 8);
  int half = (int)((offset / 4) & 1);
  codeword_t *cw;
  uint64_t corrected;
  int status;

  if (!word_mapped(m, slice, word))
    return SAE_DECERR;
  cw = &m->bank[bank][slice][word];
  status = sae_hsiao_decode(cw->data, cw->check, &corrected);

  if (!write) {
    if (status == 2) {
      m->ded[bank] += m->ded[bank] != 0xFFFFFFFFu;
      *rdata = (uint32_t)(cw->data >> (32 * half));
      return SAE_SLVERR;
    }
    if (status == 1) {
      m->corr[bank] += m->corr[bank] != 0xFFFFFFFFu;
      cw->data = corrected;
      cw->check = sae_hsiao_check(corrected);
    }
    *rdata = (uint32_t)(corrected >> (32 * half));
    return SAE_OKAY;
  }

  if (!forced && !bank_writable(m, bank))
    return SAE_SLVERR;

  if (status == 2) {
    if ((strb & 0xF) != 0xF)
      return SAE_SLVERR;
    if (m->stage_valid && m->stage_bank == bank && m->stage_slice == slice &&
        m->stage_word == word && m->stage_half != half) {
      uint64_t low = half ? m->stage_data : data;
      uint64_t high = half ? data : m->stage_data;
      cw->data = low | (high << 32);
      cw->check = sae_hsiao_check(cw->data);
      m->stage_valid = 0;
      return SAE_OKAY;
    }
    m->stage_valid = 1;
    m->stage_bank = bank;
    m->stage_slice = slice;
    m->stage_word = word;
    m->stage_half = half;
    m->stage_data = data;
    return SAE_OKAY;
  }

  if (status == 1)
    m->corr[bank] += m->corr[bank] != 0xFFFFFFFFu;
  for (int byte = 0; byte < 4; byte++) {
    if ((strb >> byte) & 1) {
      int bit = 32 * half + 8 * byte;
      corrected &= ~(0xFFull << bit);
      corrected |= (uint64_t)((data >> (8 * byte)) & 0xFF) << bit;
    }
  }
  cw->data = corrected;
  cw->check = sae_hsiao_check(corrected);
  return SAE_OKAY;
}

/* ------------------------------------------------------------------------ */
/* Crossing processing                                                       */

static void calibrate(const sae_model_t *m, const xing_t *x, uint32_t *energy)
{
  for (int ch = 0; ch < m->channels; ch++) {
    int lane = ch / 8;
    uint32_t e = 0;
    if (((x->lane_en >> lane) & 1) && !((x->lane_err_raw >> lane) & 1)) {
      long at = x->arrival[ch] + PED_GAIN_SAMPLE;
      uint32_t ped = sae_history_at(&m->ped_history[ch], at);
      uint32_t gain = sae_history_at(&m->gain_history[ch], at);
      int32_t diff = (int32_t)x->raw[ch] - (int32_t)ped;
      if (diff < 0)
        diff = 0;
      e = ((uint32_t)diff * gain + 128) >> 8;
      if (e > 65535)
        e = 65535;
    }
    energy[ch] = e;
  }
}

static void compute_frame(sae_model_t *m, xing_t *x)
{
  uint32_t energy[SAE_MAX_CH];
  uint32_t sum = 0;
  unsigned exponent;
  unsigned qoffset = sae_history_at(&m->qoffset_history, x->t_last + QOFFSET_SAMPLE);
  unsigned zs_thr = sae_history_at(&m->zs_thr_history, x->t_last + ZS_THR_SAMPLE);
  int saturated = 0;
  int truncated = 0;
  uint8_t act[SAE_MAX_CH];
  uint16_t *w = x->words;
  int n = x->n_out;
  int total = 10 * n;
  unsigned lane_err = x->lane_err_raw & x->lane_en & ((1u << m->lanes) - 1);

  calibrate(m, x, energy);
  if (m->trace) {
    printf("model %ld: crossing bx %u lane errors %02x energies", m->cycle, x->bx, lane_err);
    for (int ch = 0; ch < m->channels; ch++)
      printf(" %u", energy[ch]);
    printf("\n");
  }
  for (int ch = 0; ch < m->channels; ch++)
    sum += energy[ch];
  {
    int e = (int)bitlen(sum) - 7 - (int)qoffset;
    exponent = (unsigned)(e < 0 ? 0 : (e > 15 ? 15 : e));
  }
  memset(act, 0, sizeof act);
  for (int ch = 0; ch < m->channels; ch++) {
    int64_t a = sae_rhe_shift(energy[ch], exponent);
    if (a > 127) {
      a = 127;
      saturated = 1;
    }
    act[ch] = (uint8_t)a;
  }

  memset(w, 0, sizeof x->words);
  w[0] = (uint16_t)(0x5000 | (x->bx & 0xFFF));
  x->trig = 0;

  if (x->mode == SAE_MODE_ENCODER) {
    int8_t w1[SAE_HIDDEN * SAE_MAX_CH];
    int8_t w2[SAE_MAX_LATENT * SAE_HIDDEN];
    uint64_t bias1[SAE_HIDDEN];
    uint64_t bias2[SAE_MAX_LATENT];
    int8_t z[SAE_MAX_LATENT];
    uint32_t score = 0;

    unpack_bank(m, x->bank, w1, w2, bias1, bias2);
    sae_network(m->channels, m->latent, w1, w2, bias1, bias2, act, NULL, z);
    for (int k = 0; k < m->latent; k++)
      score += (uint32_t)(z[k] * z[k]);
    x->score = score;

    for (int k = 0; k < 8; k++)
      w[2 + k] = (uint16_t)(((uint8_t)z[2 * k + 1] << 8) | (uint8_t)z[2 * k]);
    w[10] = (uint16_t)(score & 0xFFFF);
    w[11] = (uint16_t)((exponent << 10) | ((score >> 16) & 0xF));
    w[12] = (uint16_t)(sum & 0xFFFF);
    w[13] = (uint16_t)((sum >> 16) & 0x3F);
  } else if (x->mode == SAE_MODE_ZERO_SUP) {
    int hits = 0;
    int room = total - 8;
    for (int ch = 0; ch < m->channels; ch++) {
      if (energy[ch] > zs_thr) {
        w[3 + ch / 16] |= (uint16_t)(1u << (ch % 16));
        if (hits < room)
          w[7 + hits] = (uint16_t)energy[ch];
        else
          truncated = 1;
        hits++;
      }
    }
    w[2] = (uint16_t)hits;
  } else {
    int used[SAE_MAX_CH] = {0};
    uint64_t numbers[2] = {0, 0};
    for (int k = 0; k < 12; k++) {
      int best = -1;
      for (int ch = 0; ch < m->channels; ch++)
        if (!used[ch] && (best < 0 || energy[ch] > energy[best]))
          best = ch;
      used[best] = 1;
      w[2 + k] = (uint16_t)energy[best];
      int bit = 6 * k;
      for (int b = 0; b < 6; b++)
        if ((best >> b) & 1)
          numbers[(bit + b) / 64] |= 1ull << ((bit + b) % 64);
    }
    for (int k = 0; k < 4; k++)
      w[14 + k] = (uint16_t)(numbers[0] >> (16 * k));
    w[18] = (uint16_t)numbers[1];
  }

  /* The saturation flag describes the encoder's activations, so bypass frames carry 0 */
  if (x->mode != 0)
    saturated = 0;
  w[1] = (uint16_t)((lane_err << 8) | ((unsigned)x->mode << 6) | ((unsigned)(n - 2) << 4) |
                    (truncated << 2) | (saturated << 1) | (x->realign & 1));
  x->computed = 1;
}

/* Cycle of the trigger comparison. A next full period still unknown at phase 9 plus the wait
   starts after it. */
static long trigger_cycle(const xing_t *x)
{
  long start = x->t_last + 1;
  if (x->next_start >= 0 && x->next_start <= x->t_last + LAYER_TWO_WAIT)
    start = x->next_start;
  return start + TRIGGER_SAMPLE;
}

/* Trigger bits and CRC */
static void finish_frame(sae_model_t *m, xing_t *x)
{
  uint16_t *w = x->words;
  int total = 10 * x->n_out;
  uint16_t crc = 0xFFFF;

  if (x->mode == SAE_MODE_ENCODER) {
    long at = trigger_cycle(x);
    uint32_t thr_hi = sae_history_at(&m->thr_hi_history, at);
    uint32_t thr_lo = sae_history_at(&m->thr_lo_history, at);
    uint32_t prescale = sae_history_at(&m->prescale_history, at);
    int selected = m->prescale_count == 0;

    m->prescale_count = m->prescale_count + 1 >= prescale ? 0 : m->prescale_count + 1;
    if (x->score >= thr_hi) {
      x->trig |= 2;
      m->cnt_hi += m->cnt_hi != 0xFFFFFFFFu;
    }
    if (x->score >= thr_lo) {
      if (selected)
        x->trig |= 1;
      m->cnt_lo += m->cnt_lo != 0xFFFFFFFFu;
    }
    w[11] |= (uint16_t)(x->trig << 14);
  }

  for (int i = 0; i < total - 1; i++)
    crc = sae_crc16_word(crc, w[i]);
  w[total - 1] = crc;
  x->finished = 1;
}

/* ------------------------------------------------------------------------ */
/* Link                                                                      */

static void lane_to_hunt(lane_t *lane)
{
  lane->locked = 0;
  lane->first = 1;
  lane->good_count = 0;
  lane->bad_count = 0;
  lane->recheck_at = -1;
}

static unsigned lock_threshold(const sae_history_t *h, long cycle)
{
  unsigned value = sae_history_at(h, cycle);
  return value ? value : 1;
}

static void lane_arm_recheck(sae_model_t *m, lane_t *lane, int lock, int count, int taken)
{
  lane->recheck_at = m->cycle + LOCK_VERDICT_DELAY;
  lane->recheck_lock = lock;
  lane->recheck_count = count;
  lane->recheck_taken = taken;
}

/* The design compares a verdict's run with LOCK_GOOD or LOCK_BAD as in effect two cycles
   after the CRC word, but a write in effect then may not have passed yet when the CRC word
   arrives. The verdict therefore decides with the values it knows and is decided again
   here, two cycles later. Only the lock state and the loss count can change. */
static void lane_recheck(sae_model_t *m, int l)
{
  lane_t *lane = &m->lane[l];
  long crc_cycle = m->cycle - LOCK_VERDICT_DELAY;
  unsigned threshold;
  int now;

  if (lane->recheck_at != m->cycle)
    return;
  lane->recheck_at = -1;
  threshold = lock_threshold(lane->recheck_lock ? &m->lock_good_history : &m->lock_bad_history, m->cycle);
  now = (unsigned)lane->recheck_count >= threshold;
  if (now == lane->recheck_taken)
    return;

  if (m->trace)
    printf("model %ld: lane %d %s after all\n", m->cycle, l,
           lane->recheck_lock ? (now ? "locks" : "does not lock") : (now ? "loses lock" : "keeps lock"));
  if (lane->recheck_lock) {
    lane->locked = now;
    if (now) {
      lane->bad_count = 0;
      lane->lock_cycle = crc_cycle;
    }
    else if (m->align_state == ALIGN_WAIT_FIRST && m->wait_first_at >= crc_cycle)
      m->align_state = ALIGN_WAIT_LOCK;
  } else if (now) {
    lane_to_hunt(lane);
    lane->lock_loss += lane->lock_loss != 0xFFFFFFFFu;
  } else {
    lane->locked = 1;
    lane->first = 0;
    lane->good_count = 0;
    lane->bad_count = lane->recheck_count;
    lane->lock_loss -= lane->lock_loss != 0 && lane->lock_loss != 0xFFFFFFFFu;
  }

  /* a header that arrived after the CRC word takes the lock state decided here */
  if (lane->index > 0 && lane->word_cycle[0] > crc_cycle)
    lane->header_locked = lane->locked;
}

static void align_first(sae_model_t *m, unsigned bx, long crc)
{
  m->target_b = (bx + 5) % SAE_ORBIT_LEN;
  m->align_state = ALIGN_MEASURE;
  m->delivered = 0;
  m->first_good_cycle = crc;
}

/* A good frame of a participant, at its verdict */
static void align_verdict(sae_model_t *m, int l, unsigned bx, long crc)
{
  unsigned bit = 1u << l;

  if (!(m->participants & bit))
    return;
  if (m->align_state == ALIGN_WAIT_FIRST) {
    if (m->cycle >= m->first_verdict_from)
      align_first(m, bx, crc);
    return;
  }
  if (m->align_state != ALIGN_MEASURE)
    return;
  if (m->delivered == 0 && crc >= m->first_good_cycle + ALIGN_RESTART) {
    if (m->trace)
      printf("model %ld: no frame b, alignment starts again on lane %d bx %u\n", m->cycle, l, bx);
    align_first(m, bx, crc);
    return;
  }
  if (bx == m->target_b && !(m->delivered & bit)) {
    if (m->delivered == 0)
      m->first_b_cycle = crc;
    m->delivered |= bit;
    m->deliver_cycle[l] = crc;
  }
}

static void lane_frame_done(sae_model_t *m, int l)
{
  lane_t *lane = &m->lane[l];
  uint16_t crc = 0xFFFF;
  unsigned bx = lane->words[0] & 0xFFF;
  int pattern_ok = (lane->words[0] >> 12) == 0xA;
  int crc_ok;
  int good;
  unsigned lock_good = lock_threshold(&m->lock_good_history, m->cycle);
  unsigned lock_bad = lock_threshold(&m->lock_bad_history, m->cycle);

  lane->recheck_at = -1;

  for (int i = 0; i < 9; i++)
    crc = sae_crc16_word(crc, lane->words[i]);
  crc_ok = crc == lane->words[9];
  good = pattern_ok && crc_ok && !lane->lost;

  if (!lane->locked) {
    if (!lane->first)
      good = good && bx == lane->expect_bx;
    if (good) {
      lane->first = 0;
      lane->good_count++;
      lane->expect_bx = (bx + 1) % SAE_ORBIT_LEN;
      lane_arm_recheck(m, lane, 1, lane->good_count, (unsigned)lane->good_count >= lock_good);
      if (lane->recheck_taken) {
        if (m->trace)
          printf("model %ld: lane %d locks\n", m->cycle, l);
        lane->locked = 1;
        lane->bad_count = 0;
        lane->lock_cycle = m->cycle;
      }
    } else {
      lane->first = 1;
      lane->good_count = 0;
      lane->skip = 1;
    }
    return;
  }

  /* The deskew takes every intact frame of a locked lane; the BX sequence only steers the lock */
  int intact = good;
  good = good && bx == lane->expect_bx;
  lane->expect_bx = ((intact ? bx : lane->expect_bx) + 1) % SAE_ORBIT_LEN;
  if (intact && lane->header_locked) {
      lane->verdict_due = 1;
      lane->verdict_crc = m->cycle;
      lane->verdict_bx = bx;
      unsigned ahead = (bx + SAE_ORBIT_LEN - lane->header_period_bx) % SAE_ORBIT_LEN;
      long period = lane->header_period + (long)ahead;
      stored_frame_t *slot = &lane->slot[period % 8];
      /* a lane gives a crossing at most one frame, so a used slot keeps its frame */
      int taken = slot->valid && slot->epoch == m->epoch && slot->period == period && slot->bx == bx;
      if (ahead <= 4 && !taken) {
        slot->valid = 1;
        slot->epoch = m->epoch;
        slot->period = period;
        slot->bx = bx;
        memcpy(slot->energy, &lane->words[1], sizeof slot->energy);
        memcpy(slot->arrival, &lane->word_cycle[1], sizeof slot->arrival);
      } else if (ahead > 4) {
        lane->align_err += lane->align_err != 0xFFFFFFFFu;
      }
  }
  if (good) {
    lane->bad_count = 0;
    return;
  }

  if (!crc_ok || lane->lost)
    lane->crc_err += lane->crc_err != 0xFFFFFFFFu;
  lane->bad_count++;
  int count = lane->bad_count;
  int taken = (unsigned)count >= lock_bad;
  if (taken) {
    if (m->trace)
      printf("model %ld: lane %d loses lock\n", m->cycle, l);
    lane_to_hunt(lane);
    lane->lock_loss += lane->lock_loss != 0xFFFFFFFFu;
  }
  lane_arm_recheck(m, lane, 0, count, taken);
}

static void lane_word(sae_model_t *m, int l, uint16_t data, int valid)
{
  lane_t *lane = &m->lane[l];
  if (lane->skip) {
    lane->skip = 0;
    return;
  }
  if (lane->index == 0) {
    lane->lost = 0;
    lane->header_period_bx = m->bx;
    lane->header_period = m->period;
    lane->header_locked = lane->locked;
  }
  lane->words[lane->index] = data;
  lane->word_cycle[lane->index] = m->cycle;
  if (!valid)
    lane->lost = 1;
  if (++lane->index == 10) {
    lane->index = 0;
    lane_frame_done(m, l);
  }
}

static void align_finish(sae_model_t *m)
{
  long latest = 0;
  for (int l = 0; l < m->lanes; l++)
    if ((m->delivered >> l) & 1 && m->deliver_cycle[l] > latest)
      latest = m->deliver_cycle[l];
  for (int l = 0; l < m->lanes; l++) {
    lane_t *lane = &m->lane[l];
    if ((m->delivered >> l) & 1) {
      lane->offset = (unsigned)(latest - m->deliver_cycle[l]);
      lane->in_window = lane->offset <= 40;
    } else {
      lane->offset = 255;
      lane->in_window = 0;
    }
  }
  if (m->trace)
    printf("model %ld: alignment on bx %u, latest crc word in cycle %ld\n", m->cycle, m->target_b, latest);
  m->move_pending = 1;
  m->move_t = latest;
  m->move_ready = m->cycle + 1;
  m->move_b = m->target_b;
  m->align_state = ALIGN_IDLE;
  /* the request of a measurement that ends at a resync's period start does not make it aligned */
  if (m->restart == RESTART_NONE)
    m->aligned_at = m->move_ready;
}

static void align_check(sae_model_t *m)
{
  unsigned enabled = m->lane_en & ((1u << m->lanes) - 1);
  unsigned locked = 0;
  for (int l = 0; l < m->lanes; l++)
    locked |= (unsigned)m->lane[l].locked << l;

  /* participants disabled before frame B leave for good */
  if (m->align_state == ALIGN_WAIT_FIRST || m->align_state == ALIGN_MEASURE) {
    m->participants &= enabled | m->delivered;
    if (m->participants == 0)
      m->align_state = ALIGN_WAIT_LOCK;
  }

  if (m->align_state == ALIGN_WAIT_LOCK && enabled && (locked & enabled) == enabled) {
    m->participants = enabled;
    m->delivered = 0;
    m->align_state = ALIGN_WAIT_FIRST;
    m->wait_first_at = m->cycle;
    /* after a lock, frames whose CRC word follows the locking one; after an enable, every
       verdict from this cycle on */
    m->first_verdict_from = m->cycle;
    for (int l = 0; l < m->lanes; l++)
      if ((enabled >> l) & 1 && m->lane[l].lock_cycle + ALIGN_VERDICT_DELAY + 1 > m->first_verdict_from)
        m->first_verdict_from = m->lane[l].lock_cycle + ALIGN_VERDICT_DELAY + 1;
  }

  for (int l = 0; l < m->lanes; l++) {
    lane_t *lane = &m->lane[l];
    if (lane->verdict_due && m->cycle >= lane->verdict_crc + ALIGN_VERDICT_DELAY) {
      lane->verdict_due = 0;
      align_verdict(m, l, lane->verdict_bx, lane->verdict_crc);
    }
  }

  if (m->align_state == ALIGN_MEASURE && m->delivered &&
      (m->delivered == m->participants ||
       m->cycle >= m->first_b_cycle + ALIGN_LEAVE_OUT + ALIGN_VERDICT_DELAY))
    align_finish(m);

  /* A resync or link-reset starts its own alignment once a measurement that could still end
     in this cycle has done so */
  if (m->restart != RESTART_NONE) {
    if (m->align_state != ALIGN_IDLE && m->trace)
      printf("model %ld: alignment given up\n", m->cycle);
    if (m->restart == RESTART_LINK_RESET) {
      m->align_state = ALIGN_WAIT_LOCK;
    } else {
      m->participants = m->restart_participants;
      m->delivered = 0;
      m->align_state = m->participants ? ALIGN_WAIT_FIRST : ALIGN_WAIT_LOCK;
      m->wait_first_at = m->cycle;
      /* a frame whose CRC word came in the last cycle before the period start still counts */
      m->first_verdict_from = m->cycle + ALIGN_VERDICT_DELAY - 1;
    }
    m->restart = RESTART_NONE;
  }
}

/* ------------------------------------------------------------------------ */
/* Schedule                                                                  */


/* An orbit-zero at the cutoff finds the counter at 0 anyway, so only a clear blocks the swap */
static int clear_pending(const sae_model_t *m)
{
  return (m->fc_pending & ((1u << SAE_FC_RESYNC) | (1u << SAE_FC_LINK_RESET))) != 0;
}

static int move_due(const sae_model_t *m, long cycle)
{
  return m->move_pending && cycle >= m->move_ready;
}

/* A request that puts phase 9 of the current crossing in this cycle matches the running schedule
   and is no move, so it does not block a cutoff */
static int move_identical(const sae_model_t *m, long cycle)
{
  long delta = cycle - m->move_t;

  if (delta < 0 || delta % 10 != 0)
    return 0;
  return (unsigned)((m->move_b + delta / 10) % SAE_ORBIT_LEN) == m->bx;
}

static void start_full(sae_model_t *m, unsigned next, int realign, int counted)
{
  unsigned natural = (m->bx + 1) % SAE_ORBIT_LEN;

  if ((m->fc_pending >> SAE_FC_ORBIT_ZERO) & 1) {
    if (natural != 0) {
      m->oz_miss += m->oz_miss != 0xFFFFFFFFu;
      realign = 1;
    }
    next = 0;
    counted = 0;
  }
  if ((m->fc_pending >> SAE_FC_RESYNC) & 1 || (m->fc_pending >> SAE_FC_LINK_RESET) & 1) {
    m->orbit = 0;
    m->epoch++;
    if ((m->fc_pending >> SAE_FC_LINK_RESET) & 1) {
      for (int l = 0; l < m->lanes; l++)
        lane_to_hunt(&m->lane[l]);
      m->restart = RESTART_LINK_RESET;
    } else {
      unsigned locked = 0;
      for (int l = 0; l < m->lanes; l++)
        locked |= (unsigned)m->lane[l].locked << l;
      m->restart_participants = locked & m->lane_en & ((1u << m->lanes) - 1);
      m->restart = RESTART_RESYNC;
    }
    m->aligned = 0;
    m->aligned_at = -1;
  }
  if ((m->fc_pending >> SAE_FC_BANK_SWAP) & 1)
    m->swap_armed = 1;
  m->fc_pending = 0;

  if (m->trace && (next != natural || m->added || m->short_period))
    printf("model %ld: full period of bx %u after bx %u%s\n", m->cycle, next, m->bx,
           m->added ? " and added cycles" : "");
  if (m->next_start_open >= 0) {
    m->ring[m->next_start_open % RING].next_start = m->cycle;
    m->next_start_open = -1;
  }
  m->bx = next;
  m->phase = 0;
  m->period++;
  m->short_period = 0;
  m->added = 0;
  m->period_realign = realign;
  m->period_counted = counted;
  m->period_bank = m->active_bank;
  if (next == 0)
    m->orbit++;
}

static void start_short(sae_model_t *m, unsigned next)
{
  if (m->trace)
    printf("model %ld: short period of bx %u\n", m->cycle, next);
  m->bx = next;
  m->phase = 8;
  m->period++;
  m->short_period = 1;
  m->added = 0;
  m->period_realign = 0;
  if (next == 0)
    m->orbit++;
}

/* Decides the cycle after the last cycle of a period or an added cycle */
static void next_period(sae_model_t *m)
{
  unsigned c = (m->bx + 1) % SAE_ORBIT_LEN;
  int at_phase_nine = !m->added && !m->short_period;

  if (!move_due(m, m->cycle - 1)) {
    start_full(m, c, 0, 1);
    return;
  }

  long delta = m->cycle - (m->move_t + 1);
  unsigned b = (unsigned)((m->move_b + 1 + delta / 10) % SAE_ORBIT_LEN);
  int p = (int)(delta % 10);
  unsigned ahead = (b + SAE_ORBIT_LEN - c) % SAE_ORBIT_LEN;

  if (b == c && p == 0) {
    if (!at_phase_nine) {
      m->aligns += m->aligns != 0xFFFFFFFFu;
      m->last_move = m->cycle;
    }
    m->move_pending = 0;
    start_full(m, c, 0, at_phase_nine);
  } else if (ahead <= 4 && !m->added) {
    start_short(m, c);
  } else if (p == 0) {
    m->aligns += m->aligns != 0xFFFFFFFFu;
    m->last_move = m->cycle;
    /* a period that repeats the current crossing skips nothing */
    if (b != c && b != m->bx)
      m->skips = m->skips + ahead < m->skips ? 0xFFFFFFFFu : m->skips + ahead;
    m->move_pending = 0;
    start_full(m, b, b != c, 0);
  } else {
    m->added = 1;
  }
}

static void end_period(sae_model_t *m)
{
  xing_t *x = &m->ring[m->head % RING];
  int swap_command;

  memset(x, 0, sizeof *x);
  x->t_last = m->cycle;
  x->bx = m->bx;
  x->next_start = -1;
  m->head++;

  if (m->short_period) {
    x->is_short = 1;
    x->sampled = 1;
    x->computed = 1;
    x->finished = 1;
    return;
  }
  m->next_start_open = m->head - 1;

  x->realign = m->period_realign;
  x->bank = m->period_bank;
  for (int l = 0; l < m->lanes; l++) {
    stored_frame_t *slot = &m->lane[l].slot[m->period % 8];
    if (slot->valid && slot->epoch == m->epoch && slot->period == m->period && slot->bx == m->bx) {
      memcpy(&x->raw[8 * l], slot->energy, sizeof slot->energy);
      memcpy(&x->arrival[8 * l], slot->arrival, sizeof slot->arrival);
      slot->valid = 0;
    } else {
      x->lane_err_raw |= 1u << l;
    }
  }

  /* A bank-swap command from this period, up to the cutoff, is folded into the swap instead of
     arming another one at the next period start. */
  swap_command = (m->fc_pending >> SAE_FC_BANK_SWAP) & 1;
  if (m->bx == SAE_ORBIT_LEN - 1 && m->period_counted && (m->swap_armed || swap_command) &&
      !clear_pending(m) && !(move_due(m, m->cycle) && !move_identical(m, m->cycle))) {
    m->cutoff_armed = m->swap_armed;
    m->swap_armed = 0;
    m->fc_pending &= ~(1u << SAE_FC_BANK_SWAP);
    m->active_bank ^= 1;
    m->last_cutoff = m->cycle;
    m->release = m->cycle + DRAIN_CYCLES;
  }
}

/* Two cycles of a frame that has no data, on the lane count of the frame before it */
static void short_frame(sae_model_t *m, xing_t *x)
{
  int n = m->last_frame_lanes;
  uint16_t crc = 0xFFFF;

  memset(x->words, 0, sizeof x->words);
  x->n_out = n;
  x->words[0] = (uint16_t)(0x5000 | (x->bx & 0xFFF));
  x->words[1] = (uint16_t)((SHORT_MODE << 6) | ((unsigned)(n - 2) << 4));
  for (int i = 0; i < 2 * n - 1; i++)
    crc = sae_crc16_word(crc, x->words[i]);
  x->words[2 * n - 1] = crc;
}

/* ------------------------------------------------------------------------ */
/* Instance                                                                  */

sae_model_t *sae_model_new(int channels, int latent)
{
  sae_model_t *m = (sae_model_t *)calloc(1, sizeof *m);
  hsiao_build();
  m->channels = channels;
  m->latent = latent;
  m->lanes = channels / 8;
  sae_model_reset(m);
  return m;
}

void sae_model_free(sae_model_t *m)
{
  free(m);
}

/* The instance holds no pointers, so a copy is a plain assignment */
sae_model_t *sae_model_clone(const sae_model_t *m)
{
  sae_model_t *c = (sae_model_t *)malloc(sizeof *c);
  if (c)
    *c = *m;
  return c;
}

void sae_model_copy(sae_model_t *to, const sae_model_t *from)
{
  *to = *from;
}

void sae_model_reset(sae_model_t *m)
{
  int channels = m->channels;
  int latent = m->latent;
  memset(m, 0, sizeof *m);
  m->trace = getenv("SAE_MODEL_TRACE") != NULL;
  m->channels = channels;
  m->latent = latent;
  m->lanes = channels / 8;

  m->cycle = -1;
  m->bx = 0;
  m->phase = 0;
  m->period_counted = 1;
  m->last_cutoff = -1000000;
  m->last_move = -1000000;
  m->last_readout = -1000000;
  m->next_start_open = -1;
  m->release = -1000000;
  m->swap_arm_at = -1;
  m->align_state = ALIGN_WAIT_LOCK;
  m->aligned_at = -1;
  for (int l = 0; l < SAE_MAX_LANES; l++) {
    lane_to_hunt(&m->lane[l]);
    m->lane[l].lock_cycle = -1000000;
  }

  m->out_lanes = 2;
  m->last_frame_lanes = 2;
  m->lane_en = (1u << m->lanes) - 1;
  m->clk_en = 0x1F;
  m->lock_good = 4;
  m->lock_bad = 4;
  for (int ch = 0; ch < SAE_MAX_CH; ch++)
    m->gain[ch] = 256;
  m->thr_hi = 0xFFFFF;
  m->thr_lo = 0xFFFFF;
  m->prescale = 1;
  m->scrub = 2;
  for (int ch = 0; ch < SAE_MAX_CH; ch++) {
    sae_history_reset(&m->ped_history[ch], m->ped[ch]);
    sae_history_reset(&m->gain_history[ch], m->gain[ch]);
  }
  sae_history_reset(&m->qoffset_history, m->qoffset);
  sae_history_reset(&m->zs_thr_history, m->zs_thr);
  sae_history_reset(&m->thr_hi_history, m->thr_hi);
  sae_history_reset(&m->thr_lo_history, m->thr_lo);
  sae_history_reset(&m->prescale_history, m->prescale);
  sae_history_reset(&m->lock_good_history, m->lock_good);
  sae_history_reset(&m->lock_bad_history, m->lock_bad);
}

void sae_model_cycle(sae_model_t *m, const uint16_t *lane_data, unsigned lane_valid,
                     int fc_valid, int fc_cmd, sae_ports_t *expect)
{
  m->cycle++;

  /* period boundaries */
  if (m->cycle == 0) {
    m->bx = 0;
    m->phase = 0;
    m->period = 0;
    m->period_counted = 1;
    m->period_bank = 0;
  } else if (m->phase == 9) {
    next_period(m);
  } else {
    m->phase++;
  }

  /* Every added or short-period cycle before the release moves it one cycle later. Until the
     release is reached, m->release assumes that no further such cycle comes. */
  if ((m->added || m->short_period) && m->cycle > m->last_cutoff && m->cycle <= m->release)
    m->release++;

  if (m->aligned_at >= 0 && m->cycle >= m->aligned_at) {
    m->aligned = 1;
    m->aligned_at = -1;
  }

  /* link */
  for (int l = 0; l < m->lanes; l++) {
    lane_recheck(m, l);
    lane_word(m, l, lane_data[l], (lane_valid >> l) & 1);
  }
  align_check(m);

  if (m->swap_arm_at >= 0 && m->cycle >= m->swap_arm_at) {
    m->swap_armed = 1;
    m->swap_arm_at = -1;
  }

  if (fc_valid) {
    m->fc_pending |= 1u << (fc_cmd & 3);
    if (m->trace)
      printf("model %ld: fast command %d in phase %d of bx %u\n", m->cycle, fc_cmd, m->phase, m->bx);
  }

  if (m->phase == 9 && !m->added)
    end_period(m);

  /* crossings in flight */
  for (long i = m->tail; i < m->head; i++) {
    xing_t *x = &m->ring[i % RING];
    if (!x->sampled && m->cycle >= x->t_last + 5) {
      x->mode = (int)m->mode;
      x->n_out = (int)m->out_lanes;
      x->lane_en = m->lane_en;
      x->sampled = 1;
      m->last_readout = m->cycle;
    }
    if (!x->computed && m->cycle >= x->t_last + 40)
      compute_frame(m, x);
    if (x->computed && !x->finished && (x->mode != SAE_MODE_ENCODER || m->cycle >= trigger_cycle(x)))
      finish_frame(m, x);
  }

  /* expected ports */
  memset(expect, 0, sizeof *expect);
  while (m->tail < m->head && m->cycle > m->ring[m->tail % RING].t_last + SAE_LATENCY)
    m->tail++;
  if (m->tail < m->head) {
    xing_t *x = &m->ring[m->tail % RING];
    long length = x->is_short ? 2 : 10;
    long frame_cycle = m->cycle - (x->t_last + SAE_LATENCY - length + 1);
    if (frame_cycle == 0) {
      if (x->is_short)
        short_frame(m, x);
      m->last_frame_lanes = x->n_out;
    }
    if (frame_cycle >= 0 && frame_cycle < length) {
      int n = x->n_out;
      for (int lane = 0; lane < n; lane++)
        expect->out_data[lane] = x->words[frame_cycle * n + lane];
      expect->out_valid = (1u << n) - 1;
      expect->out_sof = frame_cycle == 0;
      expect->out_eof = frame_cycle == length - 1;
      if (frame_cycle == 0) {
        expect->trig_valid = 1;
        expect->trig_bits = x->trig;
        expect->trig_bx = x->bx;
      }
      if (frame_cycle == length - 1)
        m->frames++;
    }
  }
}

/* ------------------------------------------------------------------------ */
/* Registers                                                                 */

enum { REG_NONE, REG_RO, REG_RW, REG_COUNTER, REG_SWAP };

typedef struct {
  int       kind;
  uint32_t *counter;
  uint32_t  value;
  uint32_t  mask;
  uint32_t  check;
} reg_t;

static uint32_t merge(uint32_t old, uint32_t data, unsigned strb)
{
  for (int byte = 0; byte < 4; byte++)
    if ((strb >> byte) & 1)
      old = (old & ~(0xFFu << (8 * byte))) | (data & (0xFFu << (8 * byte)));
  return old;
}

static unsigned locked_lanes(const sae_model_t *m)
{
  unsigned locked = 0;
  for (int l = 0; l < m->lanes; l++)
    locked |= (unsigned)m->lane[l].locked << l;
  return locked;
}

/* STATUS still shows the old roles in the cutoff cycle itself, while bank writes of that
   cycle already meet the new ones. A bank-swap command folded into the swap never arms it,
   so it never shows as pending. */
static int status_pending(const sae_model_t *m)
{
  return m->swap_armed || (m->cycle == m->last_cutoff && m->cutoff_armed);
}

static int status_bank(const sae_model_t *m)
{
  return m->active_bank ^ (m->cycle == m->last_cutoff);
}

static int status_draining(const sae_model_t *m)
{
  return m->cycle > m->last_cutoff && m->cycle <= m->release;
}

/* Looks a register up; check is the part of its value that the testbench can predict */
static reg_t lookup(sae_model_t *m, unsigned addr)
{
  reg_t r = {REG_NONE, NULL, 0, 0xFFFFFFFFu, 0xFFFFFFFFu};
  unsigned region = addr & 0xFC00;
  unsigned offset = addr & 0x3FF;

  switch (region) {
  case 0x0000:
    switch (offset) {
    case 0x000: r.kind = REG_RO; r.value = 0x53414531; break;
    case 0x004:
      r.kind = REG_RO;
      r.value = (1u << 24) | (24u << 16) | ((unsigned)m->latent << 8) | (unsigned)m->channels;
      break;
    case 0x008: r.kind = REG_RW; r.value = m->mode; r.mask = 0x3; break;
    case 0x00C: r.kind = REG_RW; r.value = m->out_lanes; r.mask = 0x7; break;
    case 0x010: r.kind = REG_RW; r.value = m->lane_en; r.mask = (1u << m->lanes) - 1; break;
    case 0x014: r.kind = REG_RW; r.value = m->clk_en; r.mask = 0x1F; break;
    case 0x018: r.kind = REG_SWAP; r.value = 0; r.mask = 0x1; break;
    case 0x01C:
      r.kind = REG_RO;
      r.value = (m->cycle >= 10) | ((unsigned)m->aligned << 1) | ((unsigned)status_pending(m) << 2) |
                ((unsigned)status_bank(m) << 3);
      break;
    case 0x020: r.kind = REG_RW; r.value = m->scratch; break;
    default: break;
    }
    break;
  case 0x0400:
    if (offset < 4 * 13 && offset % 4 == 0) {
      r.kind = REG_COUNTER;
      r.counter = &m->upset[offset / 4];
    }
    break;
  case 0x0800:
    switch (offset) {
    case 0x000: r.kind = REG_RO; r.value = m->bx; r.check = 0; break;
    case 0x004: r.kind = REG_RO; r.value = m->orbit; r.check = 0; break;
    case 0x008:
      r.kind = REG_RO;
      r.value = (unsigned)m->phase | ((unsigned)status_pending(m) << 4);
      r.check = 0x10;
      break;
    case 0x00C: r.kind = REG_COUNTER; r.counter = &m->oz_miss; break;
    case 0x010: r.kind = REG_COUNTER; r.counter = &m->aligns; break;
    case 0x014: r.kind = REG_COUNTER; r.counter = &m->skips; break;
    default: break;
    }
    break;
  case 0x1000:
    if (offset == 0x000) {
      r.kind = REG_RW; r.value = m->lock_good; r.mask = 0xF;
    } else if (offset == 0x004) {
      r.kind = REG_RW; r.value = m->lock_bad; r.mask = 0xF;
    } else if (offset == 0x008) {
      unsigned window = 0;
      for (int l = 0; l < m->lanes; l++)
        window |= (unsigned)m->lane[l].in_window << l;
      r.kind = REG_RO;
      r.value = locked_lanes(m) | (window << 8) | ((unsigned)m->aligned << 16);
    } else if (offset >= 0x100 && (offset - 0x100) / 0x20 < (unsigned)m->lanes) {
      lane_t *lane = &m->lane[(offset - 0x100) / 0x20];
      switch ((offset - 0x100) % 0x20) {
      case 0x00:
        r.kind = REG_RO;
        r.value = (unsigned)lane->locked | ((unsigned)lane->in_window << 1);
        break;
      case 0x04: r.kind = REG_COUNTER; r.counter = &lane->crc_err; break;
      case 0x08: r.kind = REG_COUNTER; r.counter = &lane->lock_loss; break;
      case 0x0C: r.kind = REG_COUNTER; r.counter = &lane->align_err; break;
      case 0x10: r.kind = REG_RO; r.value = lane->offset & 0xFF; break;
      default: break;
      }
    }
    break;
  case 0x1400:
    if (offset < 0x100 && offset / 4 < (unsigned)m->channels && offset % 4 == 0) {
      r.kind = REG_RW; r.value = m->ped[offset / 4]; r.mask = 0xFFFF;
    } else if (offset >= 0x100 && offset < 0x200 && (offset - 0x100) / 4 < (unsigned)m->channels &&
               offset % 4 == 0) {
      r.kind = REG_RW; r.value = m->gain[(offset - 0x100) / 4]; r.mask = 0xFFF;
    } else if (offset == 0x200) {
      r.kind = REG_RW; r.value = m->qoffset; r.mask = 0xF;
    }
    break;
  case 0x1800:
    switch (offset) {
    case 0x000: r.kind = REG_RW; r.value = m->thr_hi; r.mask = 0xFFFFF; break;
    case 0x004: r.kind = REG_RW; r.value = m->thr_lo; r.mask = 0xFFFFF; break;
    case 0x008: r.kind = REG_RW; r.value = m->prescale; r.mask = 0xFFFF; break;
    case 0x00C: r.kind = REG_COUNTER; r.counter = &m->cnt_hi; break;
    case 0x010: r.kind = REG_COUNTER; r.counter = &m->cnt_lo; break;
    case 0x014: r.kind = REG_RW; r.value = m->zs_thr; r.mask = 0xFFFF; break;
    default: break;
    }
    break;
  case 0x2000:
    switch (offset) {
    case 0x000:
      r.kind = REG_RO;
      r.value = (unsigned)status_bank(m) | ((unsigned)status_pending(m) << 1) |
                ((unsigned)status_draining(m) << 2) | ((unsigned)(m->cycle >= 10) << 3);
      break;
    case 0x004: r.kind = REG_RW; r.value = m->scrub; r.mask = 0xFFFF; break;
    case 0x008: r.kind = REG_COUNTER; r.counter = &m->corr[0]; break;
    case 0x00C: r.kind = REG_COUNTER; r.counter = &m->corr[1]; break;
    case 0x010: r.kind = REG_COUNTER; r.counter = &m->ded[0]; break;
    case 0x014: r.kind = REG_COUNTER; r.counter = &m->ded[1]; break;
    default: break;
    }
    break;
  default:
    break;
  }
  if (r.counter)
    r.value = *r.counter;
  return r;
}

static void store_rw(sae_model_t *m, unsigned addr, uint32_t value)
{
  unsigned region = addr & 0xFC00;
  unsigned offset = addr & 0x3FF;
  if (region == 0x0000) {
    switch (offset) {
    case 0x008: m->mode = value; break;
    case 0x00C: m->out_lanes = value; break;
    case 0x010: m->lane_en = value; break;
    case 0x014: m->clk_en = value; break;
    case 0x020: m->scratch = value; break;
    default: break;
    }
  } else if (region == 0x1000) {
    long from = m->cycle + LINK_WRITE_DELAY;
    if (offset == 0x000) {
      m->lock_good = value;
      sae_history_set(&m->lock_good_history, from, value);
    } else {
      m->lock_bad = value;
      sae_history_set(&m->lock_bad_history, from, value);
    }
  } else if (region == 0x1400) {
    long from = m->cycle + CALIBRATION_WRITE_DELAY;
    if (offset < 0x100) {
      m->ped[offset / 4] = (uint16_t)value;
      sae_history_set(&m->ped_history[offset / 4], from, value);
    } else if (offset < 0x200) {
      m->gain[(offset - 0x100) / 4] = (uint16_t)value;
      sae_history_set(&m->gain_history[(offset - 0x100) / 4], from, value);
    } else {
      m->qoffset = value;
      sae_history_set(&m->qoffset_history, from, value);
    }
  } else if (region == 0x1800) {
    long from = m->cycle + TRIGGER_WRITE_DELAY;
    switch (offset) {
    case 0x000:
      m->thr_hi = value;
      sae_history_set(&m->thr_hi_history, from, value);
      break;
    case 0x004:
      m->thr_lo = value;
      sae_history_set(&m->thr_lo_history, from, value);
      break;
    case 0x008:
      m->prescale = value;
      sae_history_set(&m->prescale_history, from, value);
      break;
    case 0x014:
      m->zs_thr = value;
      sae_history_set(&m->zs_thr_history, from, value);
      break;
    default: break;
    }
  } else if (region == 0x2000) {
    m->scrub = value;
  }
}

static int is_bank(uint32_t addr)
{
  unsigned low = addr & 0xFFFF;
  return (addr >> 16) == 0 && low >= 0x8000 && low < 0xC000;
}

static int outside_map(uint32_t addr)
{
  return (addr >> 16) != 0 || (addr & 3) != 0;
}

int sae_model_write(sae_model_t *m, uint32_t addr, uint32_t data, unsigned strb)
{
  reg_t r;
  uint32_t value;
  if (outside_map(addr))
    return SAE_DECERR;
  if (is_bank(addr))
    return bank_access(m, addr, 1, data, strb, NULL, 0);
  r = lookup(m, addr & 0xFFFF);
  switch (r.kind) {
  case REG_RO:
    return SAE_SLVERR;
  case REG_COUNTER:
    *r.counter = 0;
    return SAE_OKAY;
  case REG_SWAP:
    if ((strb & 1) && (data & 1) && !m->swap_armed && m->swap_arm_at < 0)
      m->swap_arm_at = m->cycle + 2;
    return SAE_OKAY;
  case REG_RW:
    value = merge(r.value, data, strb) & r.mask;
    if ((addr & 0xFFFF) == 0x008 && value == 3)
      return SAE_SLVERR;
    if ((addr & 0xFFFF) == 0x00C && (value < 2 || value > 4))
      return SAE_SLVERR;
    store_rw(m, addr & 0xFFFF, value);
    return SAE_OKAY;
  default:
    return SAE_DECERR;
  }
}

/* Register child that the decoder passes an access to: 0 for none (DECERR), 1 for the weight
   store, 2 and up for the register files from the global one on */
int sae_model_child(sae_model_t *m, uint32_t addr)
{
  unsigned low = addr & 0xFFFF;
  unsigned region = low & 0xFC00;
  if (outside_map(addr))
    return 0;
  if (is_bank(addr)) {
    unsigned offset = low - (low >= 0xA000 ? 0xA000 : 0x8000);
    return word_mapped(m, (int)(offset / 0x80), (int)((offset % 0x80) / 8)) ? 1 : 0;
  }
  if (lookup(m, low).kind == REG_NONE)
    return 0;
  if (region == 0x2000)
    return 1;
  return 2 + (int)(region >> 10);
}

int sae_model_bank_write_forced(sae_model_t *m, uint32_t addr, uint32_t data, unsigned strb)
{
  if (!is_bank(addr) || outside_map(addr))
    return SAE_DECERR;
  return bank_access(m, addr, 1, data, strb, NULL, 1);
}

/* An upset in a stored codeword: bit 0 to 63 is a data bit, 64 to 71 a check bit */
int sae_model_bank_flip(sae_model_t *m, int bank, int slice, int word, int bit)
{
  codeword_t *cw;
  if (bank < 0 || bank > 1 || slice < 0 || slice >= SAE_SLICES || word < 0 ||
      word >= SAE_SLICE_WORDS || bit < 0 || bit > 71)
    return -1;
  cw = &m->bank[bank][slice][word];
  if (bit < 64)
    cw->data ^= 1ull << bit;
  else
    cw->check ^= (uint8_t)(1u << (bit - 64));
  return 0;
}

int sae_model_read(sae_model_t *m, uint32_t addr, uint32_t *data, uint32_t *mask)
{
  reg_t r;
  *data = 0;
  *mask = 0xFFFFFFFFu;
  if (outside_map(addr))
    return SAE_DECERR;
  if (is_bank(addr))
    return bank_access(m, addr, 0, 0, 0, data, 0);
  r = lookup(m, addr & 0xFFFF);
  if (r.kind == REG_NONE)
    return SAE_DECERR;
  *data = r.value & r.mask;
  *mask = r.check;
  return SAE_OKAY;
}

long sae_model_info(sae_model_t *m, int key)
{
  switch (key) {
  case SAE_INFO_CYCLE: return m->cycle;
  case SAE_INFO_ALIGNED: return m->aligned;
  case SAE_INFO_LAST_CUTOFF: return m->last_cutoff;
  case SAE_INFO_ACTIVE_BANK: return m->active_bank;
  case SAE_INFO_SWAP_PENDING: return m->swap_armed;
  case SAE_INFO_LAST_MOVE: return m->last_move;
  case SAE_INFO_PHASE: return m->added ? 10 : m->phase;
  case SAE_INFO_BX: return m->bx;
  case SAE_INFO_LOCKED: return locked_lanes(m);
  case SAE_INFO_FRAMES: return m->frames;
  case SAE_INFO_ALIGN_BUSY: return m->align_state != ALIGN_IDLE || m->move_pending || m->aligned_at >= 0;
  case SAE_INFO_ALIGN_TARGET: return m->align_state == ALIGN_MEASURE ? (long)m->target_b : -1;
  case SAE_INFO_LAST_READOUT: return m->last_readout;
  case SAE_INFO_RELEASE: return m->release;
  default: return -1;
  }
}
