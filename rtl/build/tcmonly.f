-GKEYSTREAM_EN=0
-GDECOMP_EN=1
-GXIP_EN=0
