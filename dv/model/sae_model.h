/* Sigtuna-AE transaction-level reference model */
#ifndef SAE_MODEL_H
#define SAE_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SAE_ORBIT_LEN   3564
#define SAE_PERIOD      10
#ifndef SAE_LATENCY
#define SAE_LATENCY     62
#endif
#define SAE_MAX_LANES   8
#define SAE_MAX_CH      64
#define SAE_HIDDEN      32
#define SAE_MAX_LATENT  16
#define SAE_SLICES      40
#define SAE_SLICE_WORDS 16

enum { SAE_OKAY = 0, SAE_EXOKAY = 1, SAE_SLVERR = 2, SAE_DECERR = 3 };
enum { SAE_MODE_ENCODER = 0, SAE_MODE_ZERO_SUP = 1, SAE_MODE_TOP12 = 2 };
enum { SAE_FC_ORBIT_ZERO = 0, SAE_FC_RESYNC = 1, SAE_FC_LINK_RESET = 2, SAE_FC_BANK_SWAP = 3 };

/* Expected port values of one cycle */
typedef struct {
  uint16_t out_data[4];
  unsigned out_valid;
  int      out_sof;
  int      out_eof;
  int      trig_valid;
  unsigned trig_bits;
  unsigned trig_bx;
} sae_ports_t;

typedef struct sae_model sae_model_t;

/* Values of one register, each with the first cycle in which it is in effect */
#define SAE_HISTORY 64

typedef struct {
  long     from[SAE_HISTORY];
  uint32_t value[SAE_HISTORY];
  int      newest;
  int      count;
} sae_history_t;

void     sae_history_reset(sae_history_t *h, uint32_t value);
void     sae_history_set(sae_history_t *h, long from, uint32_t value);
uint32_t sae_history_at(const sae_history_t *h, long cycle);

/* Arithmetic shared with the network check */
uint16_t sae_crc16_word(uint16_t crc, uint16_t word);
uint8_t  sae_hsiao_check(uint64_t data);
int      sae_hsiao_decode(uint64_t data, uint8_t check, uint64_t *corrected);
int64_t  sae_rhe_shift(int64_t value, unsigned shift);
int      sae_requant(int32_t acc, uint64_t bias_word);
void     sae_network(int channels, int latent,
                     const int8_t *w1, const int8_t *w2,
                     const uint64_t *bias1, const uint64_t *bias2,
                     const uint8_t *act, int8_t *hidden, int8_t *latent_out);

/* Model instance */
sae_model_t *sae_model_new(int channels, int latent);
void     sae_model_free(sae_model_t *m);
sae_model_t *sae_model_clone(const sae_model_t *m);
void     sae_model_copy(sae_model_t *to, const sae_model_t *from);
void     sae_model_reset(sae_model_t *m);
void     sae_model_cycle(sae_model_t *m, const uint16_t *lane_data, unsigned lane_valid,
                         int fc_valid, int fc_cmd, sae_ports_t *expect);
int      sae_model_write(sae_model_t *m, uint32_t addr, uint32_t data, unsigned strb);
int      sae_model_bank_write_forced(sae_model_t *m, uint32_t addr, uint32_t data, unsigned strb);
int      sae_model_read(sae_model_t *m, uint32_t addr, uint32_t *data, uint32_t *mask);
int      sae_model_child(sae_model_t *m, uint32_t addr);
int      sae_model_bank_flip(sae_model_t *m, int bank, int slice, int word, int bit);
long     sae_model_info(sae_model_t *m, int key);

/* Keys of sae_model_info */
enum {
  SAE_INFO_CYCLE = 0,
  SAE_INFO_ALIGNED,
  SAE_INFO_LAST_CUTOFF,
  SAE_INFO_ACTIVE_BANK,
  SAE_INFO_SWAP_PENDING,
  SAE_INFO_LAST_MOVE,
  SAE_INFO_PHASE,
  SAE_INFO_BX,
  SAE_INFO_LOCKED,
  SAE_INFO_FRAMES,
  SAE_INFO_ALIGN_BUSY,
  SAE_INFO_LAST_READOUT,
  SAE_INFO_RELEASE,
  SAE_INFO_ALIGN_TARGET
};

#ifdef __cplusplus
}
#endif

#endif
