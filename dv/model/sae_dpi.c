/* DPI-C layer between the testbench and the reference model */
#include "sae_model.h"

#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static sae_model_t *model;

void sae_dpi_init(int channels, int latent)
{
  if (model)
    sae_model_free(model);
  model = sae_model_new(channels, latent);
}

void sae_dpi_reset(void)
{
  sae_model_reset(model);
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

/* Second copy of the model that took one register write at its handshake instead of its
   response. The testbench keeps it while a read-out may fall between the two, and the
   first cycle in which the copies disagree decides which one the design followed. */
static sae_model_t *branch;
static sae_model_t *peek_model;
static sae_model_t *peek_branch;

void sae_dpi_branch_open(int addr, int data, int strb)
{
  if (branch)
    sae_model_copy(branch, model);
  else
    branch = sae_model_clone(model);
  sae_model_write(branch, (uint32_t)addr, (uint32_t)data, (unsigned)strb);
}

void sae_dpi_branch_cycle(const int *lane_data, int lane_valid, int fc_valid, int fc_cmd)
{
  uint16_t words[SAE_MAX_LANES];
  sae_ports_t ignored;
  for (int l = 0; l < SAE_MAX_LANES; l++)
    words[l] = (uint16_t)lane_data[l];
  sae_model_cycle(branch, words, (unsigned)lane_valid, fc_valid, fc_cmd, &ignored);
}

static int ports_equal(const sae_ports_t *a, const sae_ports_t *b)
{
  for (int lane = 0; lane < 4; lane++)
    if (a->out_data[lane] != b->out_data[lane])
      return 0;
  return a->out_valid == b->out_valid && a->out_sof == b->out_sof && a->out_eof == b->out_eof &&
         a->trig_valid == b->trig_valid && a->trig_bits == b->trig_bits && a->trig_bx == b->trig_bx;
}

/* Steps scratch copies of both through the coming cycle and compares them with the design's
   ports. Returns 0 while they agree, 1 when the design follows the model, 2 when it follows
   the branch (which then replaces the model), 3 when it follows neither. */
int sae_dpi_branch_pick(const int *lane_data, int lane_valid, int fc_valid, int fc_cmd,
                        const int *seen_data, int seen_valid, int seen_sof, int seen_eof,
                        int seen_trig_valid, int seen_trig_bits, int seen_trig_bx)
{
  uint16_t words[SAE_MAX_LANES];
  sae_ports_t from_model;
  sae_ports_t from_branch;
  sae_ports_t seen;
  if (!peek_model) {
    peek_model = sae_model_clone(model);
    peek_branch = sae_model_clone(branch);
  } else {
    sae_model_copy(peek_model, model);
    sae_model_copy(peek_branch, branch);
  }
  for (int l = 0; l < SAE_MAX_LANES; l++)
    words[l] = (uint16_t)lane_data[l];
  sae_model_cycle(peek_model, words, (unsigned)lane_valid, fc_valid, fc_cmd, &from_model);
  sae_model_cycle(peek_branch, words, (unsigned)lane_valid, fc_valid, fc_cmd, &from_branch);
  if (ports_equal(&from_model, &from_branch))
    return 0;
  memset(&seen, 0, sizeof seen);
  for (int lane = 0; lane < 4; lane++)
    seen.out_data[lane] = (uint16_t)seen_data[lane];
  seen.out_valid = (unsigned)seen_valid;
  seen.out_sof = seen_sof;
  seen.out_eof = seen_eof;
  seen.trig_valid = seen_trig_valid;
  seen.trig_bits = (unsigned)seen_trig_bits;
  seen.trig_bx = (unsigned)seen_trig_bx;
  if (ports_equal(&seen, &from_model))
    return 1;
  if (ports_equal(&seen, &from_branch)) {
    sae_model_copy(model, branch);
    return 2;
  }
  return 3;
}

int sae_dpi_info(int key)
{
  return (int)sae_model_info(model, key);
}

#ifdef __cplusplus
}
#endif
