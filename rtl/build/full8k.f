-GKEYSTREAM_EN=1
-GDECOMP_EN=1
-GXIP_EN=1
-GTCM_BANK_BYTES=8192
