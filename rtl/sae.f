-f rtl/common/common.f
-f rtl/axil/axil.f
-f rtl/timing/timing.f
-f rtl/link/link.f
-f rtl/front/front.f
-f rtl/encoder/encoder.f
-f rtl/weights/weights.f
-f rtl/trigger/trigger.f
-f rtl/output/output.f
rtl/top/sae_top.sv
