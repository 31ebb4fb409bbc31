-f rtl/fzo.f
-GSTS_NUM=12
