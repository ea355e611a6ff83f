-F mtp_dfe.f
-GNumChains=1
