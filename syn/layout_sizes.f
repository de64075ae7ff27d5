+define+TXD_NUM_CLUSTERS=1
+define+TXD_NUM_LANES=8
+define+TXD_L2_BANK_KIB=16
+define+TXD_NUM_PAGES=256
+define+TXD_CTX_ENTRIES=256
