rtl/encoder/sae_encoder_pkg.sv
rtl/encoder/sae_encoder_period.sv
rtl/encoder/sae_encoder_seq.sv
rtl/encoder/sae_encoder_hidden.sv
rtl/encoder/sae_encoder_tree.sv
rtl/encoder/sae_encoder_column.sv
rtl/encoder/sae_encoder_operands.sv
rtl/encoder/sae_encoder_array.sv
rtl/encoder/sae_encoder_out.sv
rtl/encoder/sae_encoder.sv
rtl/encoder/sae_requant_lane.sv
rtl/encoder/sae_requant_readahead.sv
rtl/encoder/sae_requant.sv
