// Types and constants shared by the encoder array modules
package sae_encoder_pkg;

  // Requantization is linted on its own and uses none of these
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned PROD_W = 2 * sae_pkg::ACT_W;  // one INT8 product
  localparam int unsigned PAIR_W = PROD_W + 1;  // two rows

  localparam int unsigned HALF_COLS = sae_pkg::COLS / 2;

  // Layer-one bias words 0 to 3 are read in cycles 2 to 5 of the period
  localparam int unsigned L1_BIAS_CYCLE = 2;
  localparam int unsigned L1_BIAS_WORDS = 4;

  // Issue to result: operand, multiply, pair sum, accumulate, result
  localparam int unsigned MAC_DEPTH = 5;

  // Cycle of the period, held at all ones once past the last one used
  localparam int unsigned CYCLE_W = 4;
  localparam logic [CYCLE_W-1:0] CYCLE_IDLE = '1;
  /* verilator lint_on UNUSEDPARAM */

  // Operation travelling down the array, one per issue cycle
  typedef struct packed {
    logic          valid;
    logic          layer2;
    logic          first;   // first operation of the crossing's layer
    logic          last;    // last one: the accumulators are final after it
    sae_pkg::seq_t seq;
  } sae_mac_tag_t;

  // Operands of the eight rows. In layer one only the low half is used and it
  // feeds all columns. In layer two the low half feeds columns 0 to 15 and the
  // high half columns 16 to 31.
  typedef struct packed {
    logic [sae_pkg::ROWS-1:0][sae_pkg::ACT_W-1:0] low;
    logic [sae_pkg::ROWS-1:0][sae_pkg::ACT_W-1:0] high;
    logic [sae_pkg::ROWS-1:0]                     low_nonzero;
    logic [sae_pkg::ROWS-1:0]                     high_nonzero;
  } sae_operands_t;

  // Crossing of a period, and whether it runs the encoder
  typedef struct packed {
    logic          valid;
    sae_pkg::seq_t seq;
  } sae_pending_t;

  // Layer-two outputs at or above the latent count are never computed
  function automatic logic latent_used(int unsigned column, int unsigned n_latent);
    return (column % HALF_COLS) < n_latent;
  endfunction

  // A layer-two column group is read when its first output is used
  function automatic logic group_used(int unsigned group, int unsigned n_latent);
    return 8 * (group % 2) < n_latent;
  endfunction

endpackage
