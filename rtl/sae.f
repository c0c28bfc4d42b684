-f rtl/common/common.f
-f rtl/axil/axil.f
-f rtl/control/control.f
-f rtl/link/link.f
-f rtl/front/front.f
-f rtl/encoder/encoder.f
-f rtl/weights/weights.f
-f rtl/output/output.f
rtl/top/sae_top.sv
