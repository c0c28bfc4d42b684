/* DPI-C layer between the testbench and the reference model */
#include "sae_model.h"

#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static sae_model_t *model;

static void tracker_reset(void);

void sae_dpi_init(int channels, int latent)
{
  if (model)
    sae_model_free(model);
  model = sae_model_new(channels, latent);
}

void sae_dpi_reset(void)
{
  sae_model_reset(model);
  tracker_reset();
}

void sae_dpi_cycle(const int *lane_data, int lane_valid, int fc_valid, int fc_cmd,
                   int *out_data, int *out_valid, int *out_sof, int *out_eof,
                   int *trig_valid, int *trig_bits, int *trig_bx)
{
  uint16_t words[SAE_MAX_LANES];
  sae_ports_t expect;
  for (int l = 0; l < SAE_MAX_LANES; l++)
    words[l] = (uint16_t)lane_data[l];
  sae_model_cycle(model, words, (unsigned)lane_valid, fc_valid, fc_cmd, &expect);
  for (int lane = 0; lane < 4; lane++)
    out_data[lane] = expect.out_data[lane];
  *out_valid = (int)expect.out_valid;
  *out_sof = expect.out_sof;
  *out_eof = expect.out_eof;
  *trig_valid = expect.trig_valid;
  *trig_bits = (int)expect.trig_bits;
  *trig_bx = (int)expect.trig_bx;
}

int sae_dpi_write(int addr, int data, int strb)
{
  return sae_model_write(model, (uint32_t)addr, (uint32_t)data, (unsigned)strb);
}

int sae_dpi_write_forced(int addr, int data, int strb)
{
  return sae_model_bank_write_forced(model, (uint32_t)addr, (uint32_t)data, (unsigned)strb);
}

int sae_dpi_read(int addr, int *data, int *mask)
{
  uint32_t value;
  uint32_t check;
  int resp = sae_model_read(model, (uint32_t)addr, &value, &check);
  *data = (int)value;
  *mask = (int)check;
  return resp;
}

int sae_dpi_bank_flip(int bank, int slice, int word, int bit)
{
  return sae_model_bank_flip(model, bank, slice, word, bit);
}

int sae_dpi_crc16_word(int crc, int word)
{
  return sae_crc16_word((uint16_t)crc, (uint16_t)word);
}

/* Pass cycles of the register decoder

   The testbench reports every handshake and the first cycle of every response, and the
   pass cycle of each request follows from them. Timed requests reach the model in the
   cycle after their pass cycle, before the model steps it, so a write is in effect from
   that cycle on and a read returns the state as the pass cycle left it. The model puts a
   calibration write into effect one cycle later still. */

#define TRACKED 256
enum { WRITES = 0, READS = 1, DIRECTIONS = 2 };

typedef struct {
  long     seq;
  uint32_t addr;
  uint32_t data;
  unsigned strb;
  long     handshake;
  int      child;
  int      timed;
  long     pass;
  long     appear;
  int      applied;
  int      resp;
  uint32_t rdata;
  uint32_t rmask;
  int      reported;
} request_t;

static request_t requests[DIRECTIONS][TRACKED];
static long request_count[DIRECTIONS];
static long first_open[DIRECTIONS];
static long last_pass[DIRECTIONS];
static int tracker_errors;

static void tracker_reset(void)
{
  memset(requests, 0, sizeof requests);
  for (int dir = 0; dir < DIRECTIONS; dir++) {
    request_count[dir] = 0;
    first_open[dir] = 0;
    last_pass[dir] = -1000000;
  }
}

/* Writes to MODE, OUT_LANES, LANE_EN, CLK_EN and SWAP, to LOCK_GOOD and LOCK_BAD, to the
   calibration registers, to THR_HI, THR_LO, PRESCALE and ZS_THR, and reads of the three
   STATUS registers are always timed, other requests only when the testbench asks */
static int always_timed(int write, uint32_t addr)
{
  if (write)
    return (addr >= 0x0008 && addr <= 0x0018) || addr == 0x1000 || addr == 0x1004 ||
           (addr >= 0x1400 && addr <= 0x1600) || (addr >= 0x1800 && addr <= 0x1808) || addr == 0x1814;
  return addr == 0x01C || addr == 0x0808 || addr == 0x2000;
}

int sae_dpi_request(int write, int addr, int data, int strb, int handshake, int timed)
{
  int dir = write ? WRITES : READS;
  long seq = request_count[dir]++;
  request_t *r = &requests[dir][seq % TRACKED];
  if (seq - first_open[dir] >= TRACKED)
    tracker_errors++;
  memset(r, 0, sizeof *r);
  r->seq = seq;
  r->addr = (uint32_t)addr;
  r->data = (uint32_t)data;
  r->strb = (unsigned)strb;
  r->handshake = handshake;
  r->child = sae_model_child(model, (uint32_t)addr);
  r->timed = timed || always_timed(write, (uint32_t)addr);
  r->pass = -1;
  r->appear = -1;
  return (int)seq;
}

void sae_dpi_appear(int write, int seq, int at)
{
  requests[write ? WRITES : READS][seq % TRACKED].appear = at;
}

/* The weight store holds four requests per direction and every other child one. The
   other children also count a response that appears in the cycle after the pass cycle. */
static int child_has_room(int dir, long seq, long pass)
{
  request_t *r = &requests[dir][seq % TRACKED];
  int depth = r->child == 1 ? 4 : 1;
  long latest = r->child == 1 ? pass : pass + 1;
  int found = 0;
  if (r->child == 0)
    return 1;
  for (long earlier = seq - 1; earlier >= 0; earlier--) {
    request_t *e = &requests[dir][earlier % TRACKED];
    if (e->seq != earlier)
      break;
    if (e->child != r->child)
      continue;
    if (++found == depth)
      return e->appear >= 0 && e->appear <= latest;
  }
  return 1;
}

/* Called in every cycle t once its handshakes and responses are reported, and before the
   model steps t. Decides which requests were passed in t-1. */
void sae_dpi_settle(int at)
{
  long pass = at - 1;
  for (int dir = 0; dir < DIRECTIONS; dir++) {
    long seq = first_open[dir];
    request_t *r;
    if (seq >= request_count[dir])
      continue;
    r = &requests[dir][seq % TRACKED];
    if (pass < r->handshake + (dir == WRITES ? 2 : 1) || pass <= last_pass[dir] ||
        !child_has_room(dir, seq, pass))
      continue;
    r->pass = pass;
    last_pass[dir] = pass;
    first_open[dir]++;
    if (r->timed) {
      if (dir == WRITES)
        r->resp = sae_model_write(model, r->addr, r->data, r->strb);
      else
        r->resp = sae_model_read(model, r->addr, &r->rdata, &r->rmask);
      r->applied = 1;
    }
  }

  /* a request that waits for long, or a response before its pass cycle, means the rules
     above do not match the design */
  for (int dir = 0; dir < DIRECTIONS; dir++) {
    request_t *r = &requests[dir][first_open[dir] % TRACKED];
    if (first_open[dir] < request_count[dir] && at - r->handshake > 300 && !r->reported) {
      r->reported = 1;
      tracker_errors++;
      printf("%s %08x with handshake %ld not passed by cycle %d (child %d, response %ld, previous pass %ld)\n",
             dir == WRITES ? "write" : "read", r->addr, r->handshake, at, r->child, r->appear, last_pass[dir]);
    }
  }

  for (int dir = 0; dir < DIRECTIONS; dir++)
    for (long seq = first_open[dir]; seq < request_count[dir]; seq++) {
      request_t *r = &requests[dir][seq % TRACKED];
      if (r->appear >= 0 && r->appear <= at && !r->reported) {
        r->reported = 1;
        tracker_errors++;
        printf("%s %08x with handshake %ld answered in cycle %ld without a pass cycle, earlier %s of its child:",
               dir == WRITES ? "write" : "read", r->addr, r->handshake, r->appear,
               dir == WRITES ? "writes" : "reads");
        for (long earlier = seq - 1, shown = 0; earlier >= 0 && shown < 4; earlier--) {
          request_t *e = &requests[dir][earlier % TRACKED];
          if (e->seq != earlier)
            break;
          if (e->child != r->child)
            continue;
          printf(" (handshake %ld pass %ld response %ld)", e->handshake, e->pass, e->appear);
          shown++;
        }
        printf(", previous pass %ld\n", last_pass[dir]);
      }
    }
}

/* Outcome of a request for the testbench: 0 untimed, 1 timed and taken by the model,
   -1 timed but not yet passed */
int sae_dpi_outcome(int write, int seq, int *resp, int *data, int *mask, int *pass)
{
  request_t *r = &requests[write ? WRITES : READS][seq % TRACKED];
  *pass = (int)r->pass;
  if (!r->timed)
    return 0;
  if (!r->applied)
    return -1;
  *resp = r->resp;
  *data = (int)r->rdata;
  *mask = (int)r->rmask;
  return 1;
}

int sae_dpi_tracker_errors(void)
{
  int errors = tracker_errors;
  tracker_errors = 0;
  return errors;
}

int sae_dpi_info(int key)
{
  return (int)sae_model_info(model, key);
}

#ifdef __cplusplus
}
#endif
