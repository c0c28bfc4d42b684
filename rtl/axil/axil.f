rtl/axil/sae_axil_queue.sv
rtl/axil/sae_axil_decoder.sv
