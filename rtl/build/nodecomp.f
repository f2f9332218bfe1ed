-GKEYSTREAM_EN=1
-GDECOMP_EN=0
-GXIP_EN=1
