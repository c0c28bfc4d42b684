/* DPI-C layer between the testbench and the reference model */
#include "sae_model.h"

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

int sae_dpi_info(int key)
{
  return (int)sae_model_info(model, key);
}

#ifdef __cplusplus
}
#endif
